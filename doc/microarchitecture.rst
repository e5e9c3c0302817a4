Groix-MTC microarchitecture
===========================

The block is a set of units joined by valid/ready or credit handshakes. A
request enters at its host's ingress, is decoded and checked by the firewall,
waits in a per-host queue of its remap bank, is translated there, waits in a
per-host sub-queue of its memory channel and issues on AXI. The completion
returns through the host's egress. The remap bank's translation stage is the
single point where the remap state of a page changes, and every operation on a
page passes the one bank that holds its table line.

::

   host[h] --> gx_host_ingress --> gx_decode --> gx_bank_queue[b] --> gx_remap_bank[b] --> gx_chan[c] --> AXI
      ^            ^  (write data)                      |   ^                |   ^              |
      |            +------------------------------------|---|----------------+   |              |
      +------- gx_host_egress <-------------------------|---|--------------------|--------------+
                                                  gx_walker[b]   gx_migrate   gx_epoch   gx_policy   gx_csr

Units
-----

.. list-table:: Units
   :header-rows: 1

   * - Module
     - Instances
     - Job
   * - ``gx_host_ingress``
     - one per host
     - Request credits, tag tracking, drops, write-data buffer
   * - ``gx_decode``
     - one per host
     - Extent match, pool page, firewall, read-return entry reservation
   * - ``gx_host_egress``
     - one per host
     - Read-return buffer, response credits, pair merging, credit stall timer,
       flush
   * - ``gx_bank_queue``
     - one per bank
     - Per-host bank queues, admission credits, weighted round robin
   * - ``gx_remap_bank``
     - one per bank
     - Remap cache pipeline and translation stage
   * - ``gx_walker``
     - one per bank
     - MSHRs, table reads, write-back buffer, table-init
   * - ``gx_chan``
     - one per channel
     - Sub-queues, trackers, WDRR, class share limiter, hazard check, AXI
   * - ``gx_migrate``
     - one
     - Migration slots, copy buffer, install, tokens, commit and abort
   * - ``gx_epoch``
     - one
     - Epoch ring, deferred-free queue, free-frame stacks
   * - ``gx_policy``
     - one
     - Software commands, pin table, quota accounting, migration requests
   * - ``gx_csr``
     - one
     - APB4 registers, command and completion queues, fault log, interrupt

Channels are numbered near first: channels 0 to NN-1 are near and NN to NN+NF-1
are far.

Hit path
--------

.. list-table:: Hit-path stages
   :header-rows: 1

   * - Cycle
     - Stage
   * - 1
     - Host request registered
   * - 2
     - Tag check, extent compare
   * - 3
     - Pool page, bank queue write (bypass when empty)
   * - 4
     - Bank arbitration and admission
   * - 5
     - RAM address registered, tag and entry RAM read of all ways
   * - 6
     - Tag compare, forwarding from the write queue and the change register
   * - 7
     - Way select, entry pick, MSHR and slot matches
   * - 8
     - Translation stage
   * - 9
     - Sub-queue write in the channel (bypass when empty)
   * - 10
     - Hazard compare, head selection
   * - 11
     - Weighted deficit round robin, tracker allocation
   * - 12
     - AR or AW valid

The response path takes at most four cycles from an R beat to the host
response. The beat is registered at the channel input. When its host has
nothing waiting, the completion is offered from the channel's output register
in the next cycle, while the tracker buffer is written as a fall-back. The
egress registers the completion and, when its queue is empty and a credit is
held, loads it straight into the response register. Otherwise the data waits
in the read-return buffer.

Reservations
------------

Nothing in the shared pipeline is refused or retried for lack of a per-host
resource, because each resource is reserved before the shared stage that needs
it.

.. list-table:: Reservations
   :header-rows: 1

   * - Resource
     - Reserved at
     - Returned when
   * - Request credit
     - Host, before sending
     - The request leaves the ingress queue
   * - Write-data buffer row (per host)
     - Ingress, when the write is accepted
     - The write's response is sent or dropped
   * - Read-return entry (per host)
     - Decoder, for reads
     - The read's response is sent or dropped
   * - Sub-queue credits (per host and bank, shared by the channels)
     - Bank admission: two for a write, one for a read, while one is free
       besides the spare (see *Translated sub-queues*); the migration engine
       takes one before each copy token
     - The entry leaves its sub-queue; the unused one of an unsplit write at
       translation
   * - Miss-buffer entry (per host and bank)
     - Bank admission
     - At lookup for a hit, after the replay for a miss
   * - Channel tracker
     - Channel issue, within the host's minimum, maximum and the shared pool
     - The completion is taken by the egress, or the class response is sent

Because a read's data always has a place in its host's read-return buffer, a
tracker is freed as soon as the egress takes the completion, whether or not
the host gives response credits.

Host port buffers
-----------------

Each host port has a write-data buffer in its ingress and a read-return buffer
in its egress. In the large and small builds (``wdb_entries`` and
``rsp_entries`` of 256) each buffer has one row per tag, and a request uses the
row of its own tag. The ingress writes the strobes and data of a write to that
row when it accepts the write, and every channel that issues a half of the
write reads the row. The egress writes the data of a read to the row of its tag
when it takes the completion, unless the completion goes straight to the
response register, and reads the row when it sends the response.

A row is in use only while its tag is outstanding, so neither buffer ever
holds a request back. A host can have all 256 tags outstanding with any mix of
reads and writes, behind slow memory or with its response credits withheld.
The rows of a host serve that host alone, and a host that fills them takes
nothing from the other hosts.

A tag is free again only after its response is sent or dropped, and that
happens after every memory access of the request has completed, both halves of
a split write included. When a host reuses a tag for a write, every channel
read of the old row has therefore ended. A read row is read when its response
is sent, long before a new request with the same tag can complete.

A write's row is not returned when its data has left for its channel. The
ingress would then have to learn from every channel when a half has read the
row, and how many halves will read it. Only the translation stage knows that
number, and an abort can still drop a held destination half unread. A held
half would also keep its row until its line is copied. One row per tag makes
this unnecessary.

The egress keeps every ready response in a response queue of 256 entries, one
per tag, so it takes every completion and error whether or not the host gives
response credits. An entry holds the op, tag and status, and the row of a read
is its tag. The queue takes up to two entries a cycle, one error and one
completion.

A build whose ``wdb_entries`` or ``rsp_entries`` is below 256 (the layout and
proof builds) takes the rows of that buffer from a free list, and holds
requests back to fit them. The ingress lets a write leave its request queue
only while fewer than ``wdb_entries`` writes are past the queue, and its buffer
has a row for every queued write on top of those. The egress then has
``rsp_entries`` rows, and its queue holds at most ``rsp_entries`` plus
``wdb_entries`` responses. Rows return at the points given in *Reservations*.
The decoder reserves a read-return entry for every read in every build. With
the 256 entries of the large and small builds the reservation never holds a
read back.

Note that the layout build therefore contains the free-list host port and not
the one of the large and small builds. The per-tag host port is timed by
synthesis of ``gx_host_ingress`` and ``gx_host_egress`` alone, and both
versions are proved and simulated (see *Formal proofs*, *One response per
request*).

Translated sub-queues
---------------------

Each channel keeps one in-order sub-queue per bank and host. Requests of one
host to one line always pass the same bank, so they share one sub-queue per
channel and keep their order. A bank appends at most one entry per channel per
cycle, and the two halves of a mirrored or held write go to two different
channels, so each sub-queue has a single write port. A host's head on a
channel is picked round robin among its bank sub-queues.

While a head waits in the issue stage of its direction, the entry behind it
may be picked too: for the same direction, or for the other direction when it
is a plain read or write (not a token or a held half) whose 12-bit line fold
differs from the head's. A host's accesses to different lines have no order,
and the hazard check orders the rest, so a sub-queue that alternates reads and
writes issues one entry per cycle. A sub-queue can then lose two entries in
one cycle, and it returns the second credit a cycle later.

Each sub-queue keeps its head, the entry behind it and one prefetched entry in
registers, with the 12-bit line folds of the first two, so that the head logic
reads them without a RAM in the path. The remaining ``xq_depth`` - 3 entries,
the body, are kept in a RAM shared by the sub-queues of one bank on the
channel. Every host owns a partition of the next power of two above the body
size, and a word is addressed by the host number followed by the body index.
Each issue stage can pop one entry per cycle, so a bank serves at most two
reads per cycle, and it keeps two copies of its RAM that every append writes
alike. Each copy is read for one stage, at an address formed from the stage's
registered sub-queue and the body read index of that sub-queue, so the pop
drives only the read enable.

A pop reads the oldest body entry in the same cycle, and the data is placed in
the first free register in the next cycle. When the prefetch register is empty
at that point, the data goes directly into the entry behind the head, or into
the head after a second pop. When both stages pop the same sub-queue, the
stage at the head reads the oldest body entry and the stage behind it the one
after. The entry behind the head is then missing for one cycle. An append
goes to a register only when the body is empty after the reads of its cycle
and a register is free, and joins the body otherwise, so the entries keep
their order. Every append writes the next free word of its partition, also
when it goes to a register, so that the pops do not drive the write enable.
That word is never read in the same cycle. An append to an empty sub-queue is
at the head in the next cycle, as with registers alone.

Each bank counts the sub-queue credits of every host, shared by the channels,
with one spare credit above ``xq_depth``. A read or a copy token takes one
credit and a write two, because the translation stage may split it into two
halves. The bank admits an operation while at least one credit is free besides
the spare, so a write can take the spare, and the unused credit of an unsplit
write comes back at translation. The halves of a split write go to different
channels, so an operation adds at most one entry to any sub-queue. At most
``xq_depth`` operations hold credits, and no sub-queue can overflow. Without
the spare, a host with one credit left could send no write, and a host that
writes to one bank would hold one operation fewer than one that reads.

The credits of one bank limit a host whose requests pass that bank, as a host
streaming over one page does. A read holds its credit for 9 cycles: 5 from
admission to the sub-queue append, 1 to the issue stage, 1 to issue, and 2
for the release to reach the bank's count. A write holds a second credit for
the 6 cycles to the return at translation, so it costs 15 credit cycles. A
stream that alternates reads and writes at one operation per cycle therefore
holds 12 credits on average. Just before one of its reads is admitted, the
operations of the eight cycles before hold 11 credits (four reads, three
writes that still hold both credits and one that holds one), and the
admission needs a credit free besides the spare, so ``xq_depth`` must be at
least 12. A head also waits in its sub-queue while the head of another host
takes its direction of the channel, and each cycle of that wait keeps the
credits of the operation for a cycle longer. The large and small builds keep
``xq_depth`` at 14, 12 for the loop and 2 for that wait. In trials with bank
queues of 16 entries, which remove most of the bank loss described below,
``gx_top_alone_then_all_small`` (``make test``) found AR and AW valid in 90.7%
of the cycles with every host backlogged at 12, 98.2% at 14 and 99.4% at 16.
The victims of ``gx_top_isolation_large`` saw 7.5 to 17.2% more read latency
than without the aggressor at 14, against 8.7 to 15.0% at 8, mostly in a
longer wait for the bank grant (19.6 to 24.1 cycles against 16.3 to 21.3).
Why the deeper sub-queues lengthen it was not examined. The layout and proof
builds keep 4 and 2.

Each bank holds a queue of ``bank_queue_depth`` requests for every host, and
the decoder of a host holds one more. When the streams of two hosts pass one
bank at once, the bank grants one request per cycle between them. A stream
stays on one page, and so on one bank, for 64 requests, so the queue of the
waiting host fills, its decoder stops, and the host's later requests wait
behind it, whichever bank they go to. Once the streams have met, they tend to stay in step and meet
again on the next bank. With sub-queues of 14 entries,
``gx_top_alone_then_all_small`` found AR and AW valid in 86.4% of the cycles
with every host backlogged at 8 entries and 98.2% at 16, where a host goes on
filling its queue while it shares a bank and the two streams drift apart.
Queues of 16 entries also let every host hold more requests inside the block,
and the victims of ``gx_top_isolation_large`` then waited longer at the banks
(13.9 to 25.8% more read latency than without the aggressor, against 7.5 to
17.2% at 8). The large and small builds therefore keep ``bank_queue_depth`` at
8 (see the known issues).

Migration protocol
------------------

A slot of ``gx_migrate`` follows these steps. Every state change of the remap
entry happens at the translation stage of the page's bank, and every bank and
channel sees the slot state through a registered view, so a change made by the
translation stage in one cycle is visible to the next operation.

1. The policy engine requests a move of page P to tier T. The engine takes a
   free slot within the host's slot limit and pops a destination frame D from
   tier T's free stack. A slot counts against its host's limit until it has
   drained (steps 6 and 7), which can be after the migration has reported its
   end. A request of a host whose running migrations already reach its limit
   is refused, but one that reaches the limit only with slots that still
   drain waits in the request register until one of them has drained, and so
   does a request that finds no slot free while any slot drains. A request
   for a page that already has a slot, a request that finds every slot
   running a copy and any request while the fatal status is set are refused
   too.
2. Install. The install operation checks at the translation stage that the
   entry is not in tier T and not migrating, sets the migrating bit and reports
   the source frame S. A failed check frees the slot and returns D to its stack
   at once, because no request ever saw D.
3. Copy tokens. For each line L the engine takes a sub-queue credit of the
   owner in P's bank and sends a token. At the translation stage L becomes
   COPYING and the token joins the owner's sub-queue on S's channel, behind
   every earlier request of the owner to P.
4. Copy. At the head of its sub-queue the token becomes a migration-class read
   of S, issued once no earlier write of the owner to L is outstanding. The
   data goes to the part of the copy buffer of S's channel, whose line the
   slot reserved before the token, and then as a migration-class write to D.
   Its write response makes L COPIED. The lines of one slot can be read and
   written in any order.
5. Host writes to P while the slot is active go to S only for a NOT_COPIED
   line, as two held halves (S and D) for a COPYING line, and as two mirrored
   halves for a COPIED line. Reads go to S. A held half at its sub-queue head
   issues once its line is COPIED.
6. Commit. When all 64 lines are COPIED, the commit operation sets the entry to
   D, clears the migrating bit and takes the slot out of the lookup. S enters
   the deferred-free queue with the current epoch. The slot record is kept
   until no held half that names it is left in any queue.
7. Abort. A copy error aborts the slot. Tokens and copies not yet issued are
   dropped, held destination halves are dropped (also when their line is
   already copied) and held source halves released. A token that reaches the
   translation stage after the abort is dropped there and returns its credit.
   Lines of the slot still in the copy buffer are dropped there, and its
   unused reservations are given back one per cycle.
   Once every token of the slot has left its sub-queue and every issued copy
   access has completed, the abort operation clears the migrating bit, and D
   enters the deferred-free queue. Writes to copied lines between the copy
   error and the abort operation are still mirrored, and the deferred entry of
   D, tagged at the abort operation, covers them.

Slots are served in the order of their allocation. Each bank takes the
installs, commits and aborts first, and then a token of the oldest slot whose
host has a sub-queue credit, with the source channels of the tokens taking
turns. The copy buffer grants its reservations in the same age order. With round robin every page of a channel copied at the same
pace, so all of them ran out of lines at about the same time and the channel
had no copy read to issue until the next pages started. In age order the
oldest page sends its tokens first, and its tail (the last reads and writes,
the commit and the start of the next page) overlaps the copies of the pages
behind it. A younger slot still sends tokens whenever the older ones cannot,
for example while their owner has no sub-queue credit in their bank. The turns
between channels matter when one host copies on two channels through one
bank. Tokens wait in the sub-queues for the share limiter and hold their
credits meanwhile, so without turns the oldest page took every credit of the
host for its own channel, and the other channel had no token to issue.

The protocol was model-checked with rumur before the RTL was written (see
``model/README.rst`` for sizes and omissions). The model found that an abort
could free its slot while a token of the slot was still queued. The token would
then have named a free or reused slot at its sub-queue head, so the abort waits
for every token, as step 7 says.

Epochs
------

The translation stage tags each request half with the current epoch, and the
epoch counter of that epoch counts it until its memory access completes or it
is dropped. The epoch advances when its period has expired and the oldest of
the four counters is zero. The head of the deferred-free queue is released
when the current epoch is past its epoch and that epoch and every older one
have drained.

Remap bank
----------

Bank arbitration in cycle 4 registers the granted operation, and the register
drives the RAM address in cycle 5. The tags and entries of every way are read
in cycle 5 and compared in cycle 6. Forwarding, the entry pick and the MSHR and
slot matches happen in cycle 7, and the translation stage in cycle 8 registers
its outputs, so a sub-queue append is seen in cycle 9.

The line change of the translation stage is registered too (the change
register), and the write queue, the accessed bits and the valid, dirty, pin and
replacement flops take it from that register in cycle 9. The change is selected
by the stage's decision and settles late in cycle 8, while each of its bits
drives the queue and the accessed bits of every way, so it is not used for
those writes in the cycle in which it is formed.

The tag and entry arrays of each way sit on single-port SRAM macros, which have
no write mask, so the translation stage never writes part of a line. Every
change that it makes to a line other than to its accessed bits (fill, install,
commit, abort, lock and relock) is formed as the whole new line and its tag,
and enters a write queue of four lines per bank. The RAMs write the head of the
queue in every cycle in which no operation reads them, that is, in the cycle
after one in which the arbiter granted nothing. When the queue is empty in
such a cycle, the RAMs write the change register's line instead, and that line
never enters the queue, so the register makes no line wait longer for the
RAMs. A line can wait in the queue while any number of operations pass it.

The arbiter leaves a cycle empty for the queue (a write bubble) only when the
queue or the change register holds a line that the RAMs do not write in that
cycle and one of these holds:

- no host within its rate has a request, so the bubble takes a cycle that the
  upper tier does not want;
- an operation that can write a line is waiting and the queue lacks room for
  it.

In any other cycle the arbiter grants as usual and the queued lines wait. The
line that the RAMs write in a cycle no longer counts for that cycle, so each
queued line costs at most one bubble. An operation that can write a line is
granted only while the queue, less the line written in that cycle, has room for
it, for the line in the change register and for every such operation ahead of
it in the pipeline, so the translation stage never waits for the queue. While there is no room, a host whose next
operation writes a line cannot be granted, and the bubbles that its waiting
writer forces drain the queue. When the weighted round robin picks such a
host, another host is granted in its place by a plain round robin within the
same rule of tiers, and the weighted round robin keeps its pointer and turn,
so the held host loses no part of its turn. The bubble is charged, in the
bank's rate counters, to the host that the operation is charged to, when the
operation is granted.

An operation in cycle 6 compares its set with every line in the write queue,
with the change register and with the line that the translation stage writes
in the same cycle, and in cycle 7 only with the translation stage's line of
that cycle. The change register is newer than every queued line, and the
translation stage's line is newer than both. The newest matching line replaces
the way read from the RAM, so an operation always sees every change made
before it reached the translation stage. Up to four changes to one way of one
set can be queued at once, and forwarding takes the newest. The change
register's line is put in place of the RAM read of its way before the queue is
compared, and turns off the queue forward of that way, so the late way select
of cycle 6 has no more inputs than before. The line taken in cycle 6 is carried to cycle 7 in the pipeline
register, because the head that the RAM writes while the operation is in
cycle 6 has left the queue by cycle 7, after the operation read the old line.

The accessed bits of each way (256 by 16 in the large build) are kept in
flops, because the PDK's register files are 46 and 64 bits wide, and the
translation stage sets or clears a bit without writing the entry and without a
bubble. It writes the whole accessed vector of the line that it changes,
through the change register. When the change register writes the accessed bits
of a way and set that cycle 5 reads, the read of that way is skipped and the
16 bits of the register's line are taken instead. An operation in cycle 6 takes
the accessed bits that the change register writes to its set from the
register, because the register writes them only at the end of that cycle. The
valid, dirty, pin and replacement bits are also kept in flops. Their read in
cycle 5 includes the change register's write of the same cycle, and cycle 6
adds the register's change in the same way as the accessed bits.

Room is counted for every fill, relock, install, commit and abort from its
grant until it leaves the translation stage, whether or not it writes, then
for its line while it is in the change register, and a line written in the
same cycle counts as gone. The victim of a fill or relock
is picked in cycle 6 with the tag compare, and a fill or relock waits while a
fill or relock of its set is in cycle 5, 6 or 7.

The cycle model of the bank pipeline found two more rules, which the RTL
follows. A way whose line has an MSHR with replays pending is never chosen as a
victim, because a replay that misses would join its own MSHR and wait forever.
A fill is granted only while the write-back buffer has room for the victim of
every fill in the pipeline, unless its line comes from a buffer entry whose
write has its response. Such a fill, and every relock, writes its dirty victim
back through its own entry in the cycle in which it installs, so it reserves
no room. A buffer full of failed write-backs, or of entries held for their
fills, therefore never blocks the operations that free it. A relock that finds
every way of its set locked drops its line and frees its entry. A lookup or migration operation whose table line
has an open MSHR parks on it even on a hit. The model also lets fills of one
set run back to back, with the way that a fill takes at the translation stage
counted as pinned for the fill behind it. The RTL keeps such fills apart
instead, which is one of the cases the model checks.

A fill also translates the host read or write at the head of its MSHR, which is
the oldest request waiting on the line. At its grant the fill takes the
request's kind, page, line, tag and write-data index from the miss buffer, and
the pipeline treats the request as a hit of that page: the slot match of cycle
7, the bypass of a token translated in the cycle before, the pair and held
halves of a write to a copying or copied line, the epoch tag and the far touch
work as for a hit. The translation stage takes the request's entry from the
installed line, sets its accessed bit in that line where it would on a hit, and
sends the request to its channel in the cycle of the install. The request
returns its miss-buffer entry there, and the rest of the MSHR's list replays as
before. When the request was the only one waiting, the MSHR is freed with the
fill and the way is not pinned. A later request to the line either joins the
MSHR and replays after it or, once the MSHR is freed, finds the installed line
by forwarding, so the requests of a line keep their order. A fill whose table
read failed, whose set is locked or that finds no victim translates nothing,
and a migration operation or visit at the head of the list replays as before. A
fill that carries a request is charged as three grants (the fill, its write
cycle and the request) at its grant, and one of them is returned through the
refund of the rate counters when the fill then installs nothing. A miss of a
host therefore costs two arbitrated operations where it cost three, while its
charge is unchanged. Because three grants can be charged at once, a
``RATE_BURST`` below 2 acts as 2 at the bank arbiters.

Each host has eight miss-buffer entries in each bank. At most two
migration operations or scanner visits that can miss are in a bank at once, and
two MSHRs are kept back for them. Migration operations get at most one grant in
four while hosts wait. An accepted migration operation waits one cycle in an
input register, where it takes its credit, before it joins the queue of
migration operations. The arbitration of cycle 4 therefore never depends on
what the migration engine offers in the same cycle.

A visit of the cold scanner waits in a one-entry queue of its bank and is
granted like a migration operation, within the same share of grants. It takes a
miss-buffer entry of the line's owner when it is granted and counts among the
operations that may wait on a table fetch. A waiting visit keeps one place of
that count for itself, so migration operations cannot hold it off. On a hit the
translation stage reports the entries that are near, not migrating and not
accessed, then clears all 16 accessed bits of the line in the accessed-bit
flops. The line becomes dirty only if a bit was set, and the clear is
forwarded to younger operations like any other line change. A visit that misses
allocates an MSHR outside its owner's quota, as a commit does, and replays as a
hit after the fill. A visit whose table read fails reports an error and no cold
entry.

A miss whose line is not in the write-back buffer waits in the walker for its
table read, marked by a pending flag on its MSHR. Each near channel has a
round-robin arbiter over the pending MSHRs whose line lies on that channel and
whose host has room in the channel's class queue, which the class reports by a
ready per host. The granted read is loaded into the channel's request register
and leaves the pending set when the class accepts it. A read in that register
that is refused because its host's queue has filled meanwhile is replaced by
the read of another host, and it is offered again once its host has room, so a
host whose class queue is full never holds back the table reads of the others.
A charged table read is the only class request that may change while it waits.
Write-backs and table reads of a channel alternate when both wait, and a
write-back that finds a refused read in the register waits until that read is
accepted or replaced.

For every host read or write sent to a far frame, the translation stage also
sends one touch to the hot-page tracker, registered with the sub-queue append.
A mirrored write is counted on its source frame when that is far, else on its
destination.

Hot-page tracker
----------------

``gx_hot_tracker`` samples the touches of the banks, counts them in one
``gx_hot_sketch`` per far channel and keeps one ``gx_hot_table`` per host. Each
bank has its own 32-bit LFSR that steps every cycle, and a touch is sampled
when every other bit of the register, masked by ``SAMPLE_LOG2``, is zero. Only
sampled touches compete for a sketch. A round-robin arbiter per far channel
takes one of them, and the others are counted in ``sample_drops``.

The sketch keeps each row in a ``gx_ram_1r1w`` of 1,024 16-bit words and
updates it by read, add and write. A row is not read in a cycle in which the
write stage writes the same column, because the RAM must never read an address
that it is writing. The count of such a skipped read is forwarded from the
stage after the write. Counts in the write stage are forwarded too. The add
stage takes the smallest of the four counts and raises only the counts equal to
it. The rows are never cleared. A register of one bit per row and column marks
the counters written in the current epoch, and a counter whose bit is clear
reads as zero.

Each table holds the page and valid flag of its 64 entries by number, and an
order list of estimate and entry number kept sorted in a shift register.
Entries unused since the epoch began sort last, by number. The smallest
estimate is therefore always at place 0, and every update takes one place out
and puts it back in order. The match stage compares the page with the 64
entries and finds the two lowest free entries, and the update stage corrects
both for the change and the forget of the cycle before. When two sketches
deliver samples of one host in one cycle, the sketch whose turn it is updates
the table, and the turn moves every cycle. A forget is compared with the
host's entries in the cycle after it arrives and clears the valid flag after
that cycle's update. From the cycle after the forget, no candidate read
answers with the page until a new sample enters it again.

A forget can overtake samples of its page. An access translated just before a
promotion commits leaves a touch that reaches the merge up to five cycles after
the forget, by which time the entry is already cleared, and the sample would
enter the now near page again. The tracker therefore keeps the forgets of the
last five cycles in a shift register. Together with the forget of the current
cycle they form six entries, and each is compared with the host and page of
each estimate at the merge. A sample that matches takes part in the merge like
any other, so drops are counted as before, and it counts in its sketch and
histogram, but it changes no entry. A touch made in the cycle of a forget or up
to five cycles before it therefore never enters the page again, and a touch
made after the forget enters it as usual. The rule also applies after a
promotion that failed, where the page stays far and comes back with its next
sample.

Reads in flight meet the same forgets. A read takes its entry in the cycle
after the request, and the entry still holds the page in the cycle of its
forget and in the next one. The read stage compares the host and page of the
entry it takes with the same six forgets and answers with a free entry on a
match. One compare of six entries thus closes both windows, the late samples
and the reads in flight.

An epoch advance travels down the pipeline as a marker beside the touches of
its cycle. The sketch clears its written-counter register when the marker
reaches the read stage, and older samples ahead of it stop writing and
forwarding. The histograms switch at the estimate stage and the tables restart
at the match stage, so every sample counts in the epoch of its touch.

.. list-table:: Hot-page tracker pipeline
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Touch registered, sampling draw
   * - 1
     - One sample per far channel, drops counted, row columns
   * - 2
     - Row read, written-counter bits read
   * - 3
     - Forwarding, smallest count, saturating increment of the smallest counts
   * - 4
     - Row write, written-counter bits set, minimum of the rows
   * - 5
     - Histogram count, merge of the sketches per host, compare with the
       recent forgets
   * - 6
     - Page compare with 64 entries, two lowest free entries
   * - 7
     - Rule, order list shift, entry write, forget

A candidate read is registered, selects the entry from the table registers in
the next cycle, and returns from a register two cycles after the read. The
answer is a free entry when the page matches one of the six recent forgets.

Cold scanner
------------

The cold scanner keeps the pool and each host's range as table-line bounds,
registered from the registers. Its walker takes two cycles per step. The first
compares the current line with every range, and the second either takes the
owner or jumps to the nearest range start ahead, so a gap between ranges costs
one step whatever its size. The walker prepares the next line while a visit is
in flight and stands still while the scanner is stopped. A visit is in flight
from its offer to a bank until its result has been applied to the lists.

The lists are held in flops. A result is compared with every entry of the
owner's list at once. In the next cycle the listed pages that are no longer
cold are removed and the others are counted, and new cold pages then enter one
per cycle. A result therefore takes three cycles plus one per new entry. Each
head is picked every cycle by a tournament over the counts of its list and
registered with its page. ``cold_valid`` is low in the cycle after a take and
while a result of that host is being applied, which keeps takes and updates off
the same list.

Policy engine
-------------

``gx_policy`` is the only unit that requests migrations. It holds the flight
and pin tables, and ``gx_policy_command`` decides software commands in a short
pipeline. ``gx_policy_quota`` keeps each host's occupancy, moves in flight,
reservation, cap and budget. It builds the reservation shortfall and each
host's headroom in a registered adder tree nine cycles deep. ``gx_policy_auto``
adds the automatic moves, with the host flags in ``gx_policy_flags`` and the
epoch timer and thresholds in ``gx_policy_threshold``. Sixteen cycles after an
epoch advance, once the tracker shows the finished histograms, the threshold
unit compares one host's bins with that host's headroom per cycle and stores
the threshold. The automatic unit then reads one hot candidate per cycle, hosts
in turn. It shifts the elapsed time by the threshold and by the period, so the
qualifying test is a 17-bit compare. The same bound is compared in that cycle
with the estimate of the host's kept candidate, or with the estimate just read
when the read is of the kept page, which drops a kept page that has fallen
behind. A promotion of a host waits while a read of that host is in this stage.

The kept candidate of each host sits in a register with its page and estimate.
A candidate that leaves the pin and flight compare replaces it after a 16-bit
compare. A round-robin arbiter over the hosts with a kept page, budget, and
headroom or a swap to start picks the host for the request port. Both its
requests and its pick are registered, and the picked host is checked again on
the current flags, so the lag can only delay a promotion. A host whose move to
near covers part of its reservation is flagged one cycle after its counters
change, which the settle count covers.

Hot candidates and cold pages taken from the scanner share one compare stage
against the pin and flight tables. A taken page waits in a hold register until
its demotion is requested or dropped. Any change to the counters holds
automatic decisions for eight cycles until the headroom has caught up.
Automatic moves are requested only while no command is queued or being decided,
and a cap demotion goes before swaps and promotions. For a swap, a host counts
as at its cap while its occupancy plus its promotions in flight less its
demotions in flight reaches its cap, so a demotion in flight does not start
another. A host at its slot limit is skipped instead of being refused.

A migration end frees its flight-table slot in the cycle it is registered,
and the forget of a promoted page leaves in the same cycle. The tracker clears
the page from its candidate table a cycle later, and reads already under way
still find it there. An answer that arrives in the cycle of the forget meets
the page in the flight table, and the tracker hides the page from every later
answer (*Hot-page tracker*), so a candidate read never offers a page whose
promotion has just ended. Cold pages need no such guard, since a page that has
just been promoted can be demoted like any other near page.

.. list-table:: Hand-off of an ended promotion, by cycle after its end
   :header-rows: 1

   * - Cycle
     - Flight table
     - Candidate table
     - Candidate read that answers
   * - 0
     - holds the page, frees the slot at the end
     - holds the page
     - can hold the page, blocked by the flight compare
   * - 1
     - none
     - compares the forget, clears the entry at the end
     - free, its entry was taken in the cycle of the forget
   * - 2
     - none
     - none
     - free, its entry was taken before it was cleared
   * - 3
     - none
     - none
     - cannot hold the page

A pin to near that ends with its page near (committed or in place) sends a
forget as well, and the tracker removes and hides the page as it does after a
promotion. The pin compare hides the page only while it is pinned, and without
the forget an unpin in the same epoch would leave a near page among the
candidates, to be promoted again for nothing. A pin that fails leaves the page
far and in the table.

A swap needs the host's kept page from the moment it starts until its
demotion is sent. A host counts as needing a swap only while it has a kept
page, so a waiting swap and a held swap demotion are dropped when the host
loses it, whether to a command that requests a migration of the page, to the
rising bound or to an epoch advance. Otherwise the demotion would spend budget
with no promotion to follow. A different page kept in its place keeps the swap
going. The taken cold page is dropped like any other that is no longer needed.

Zipf reads at full size
~~~~~~~~~~~~~~~~~~~~~~~

The target is that at least 85% of host reads are served from the near tier
after eight epochs, with Zipf 0.99 reads over 65,536 pages per host and a hot
set that fits the quota. The ``zipf`` test measures it over the ninth epoch.
You run the full-size cases with ``make perf`` (the ``gx_top_zipf_full_*``
entries of ``dv/tests/top.list``).

Every run uses the settings below. Each host's Zipf ranks are a random
permutation of its pages, and a read picks a random line of its page.

.. list-table:: Settings of the full-size runs
   :header-rows: 1

   * - Setting
     - Value
   * - Pages a host
     - 65,536, every one far in its own frame after table-init, with the near
       tier empty
   * - Read rate
     - a read in 12% of cycles for each host, with at most 8 queued
   * - ``SAMPLE_LOG2``
     - 1 (one far access in two sampled)
   * - ``SCAN_INTERVAL``
     - 256
   * - ``POLICY_CTRL``
     - ``PROMOTE`` only, so no swaps
   * - ``CLASS_SHARE``
     - 2,048
   * - Quota of every host
     - reservation 0, cap 32,768, budget 12,389 an epoch, no slot limit,
       weight 1
   * - Epoch
     - 2^18 cycles with one host, 2^21 with eight (long enough to copy the
       hot set of every host twice in eight epochs at one line a cycle); the
       small build runs 2^18 and 2^19

The hottest 12,389 pages of a host take 85% of its reads. The quota's hot set
is the 32,768 hottest pages, the most the cap lets a host hold near, and it
takes 93.7%. The other 6.3% of reads are far under any placement.

Read classes
^^^^^^^^^^^^

The test counts a host read when its R beat completes on a channel, and
takes a read with ``qos`` 0 on a near channel as served from near and one on
a far channel as served from far. It finds the page of each read from the
frame it addresses. A frame holds the page that table-init placed there until
a copy writes it, and the test learns the page of a copy from the data of the
class read that fetched it. Every far read falls in exactly one class, decided
when its AR is accepted, in this order:

.. list-table:: Classes of far reads
   :header-rows: 1

   * - Class
     - Reads it holds
   * - First epoch
     - Every far read before the test sees ``EPOCH`` advance for the first
       time (it polls every 1/256 of an epoch). No histogram exists then, and
       the threshold is 16, so no candidate qualifies.
   * - Moving
     - Reads of a page whose promotion the policy engine has requested and
       that is not known to be far again. The request waits for its copy or
       is being copied, or the read was translated before the commit and
       reached the channel after it.
   * - Demoted
     - Reads of a page that is far after a committed demotion
   * - Not chosen
     - Every other far read. The page was never promoted, or its promotions
       ended without a commit. These reads are split again by whether the
       page lies in the quota's hot set.

The classes add up to the far reads of each host and epoch, and the test
fails if they do not. Reads of the first epoch never fall in the measured
window, but the epoch promotes almost nothing, so it delays every later
promotion by one epoch.

The not-chosen reads of the quota's hot set have two causes, which the test
separates per host and epoch by comparing the share of reads that its N near
pages take with the share the hottest N pages would take. The gap between the
two is the choice loss, which comes from promoting colder pages than the
hottest. The gap between the hottest N pages and the quota's hot set (93.7%) is
the count loss, which comes from moving too few pages.

Results
^^^^^^^

.. list-table:: Full-size runs (ninth epoch)
   :header-rows: 1

   * - Make target (test)
     - Build, hosts, epoch
     - Served from near
     - Far reads of host 0 by class
     - Near pages of host 0, share of its reads, hottest of that number
     - Wall time
   * - ``make perf`` (``gx_top_zipf_full_one_large``)
     - large, 1, 2^18
     - 85.7% (26,118 of 30,467); 84.9% with ``SEED=11``
     - 4,349: moving 10, not chosen 4,339 (2,797 in the quota's hot set)
     - 21,581, 85.7%, 90.0%
     - 15 min
   * - ``make perf PERF_TESTS=gx_top_zipf_full_small``
     - small, 2, 2^18
     - 73.7% (46,254 of 62,734)
     - 8,240: moving 2, not chosen 8,238 (6,402 in the quota's hot set)
     - 7,951, 74.4%, 81.0%
     - 8 min
   * - ``make perf PERF_TESTS=gx_top_zipf_full_small_epoch19``
     - small, 2, 2^19
     - 81.3% (102,506 of 126,013)
     - 11,811: moving 2, not chosen 11,809 (8,188 in the quota's hot set)
     - 15,806, 82.1%, 87.2%
     - 10 min

The eight-host run (``make perf``, ``gx_top_zipf_full_large``) meets the
target with 85.3% and took 118 minutes of wall time. Its hosts move in step, within four pages of
each other at every epoch, and the table gives all hosts together.

.. list-table:: Eight hosts on the large build, epochs of 2^21 cycles
   :header-rows: 1

   * - Epoch
     - Served from near
     - Far reads: moving, not chosen (in the quota's hot set)
     - Near pages a host
     - Share of reads of those pages, hottest of that number
     - Promotions
     - Flight table full
   * - 2
     - 56.8%
     - 768, 869,529 (744,168)
     - 2,797 to 2,800
     - 64.5%, 71.8%
     - 22,369
     - 89%
   * - 4
     - 73.0%
     - 69, 544,096 (421,893)
     - 8,319 to 8,320
     - 75.0%, 81.5%
     - 22,149
     - 90%
   * - 6
     - 79.4%
     - 45, 413,831 (297,364)
     - 13,794 to 13,796
     - 80.6%, 86.0%
     - 21,686
     - 90%
   * - 8
     - 83.6%
     - 25, 329,232 (219,245)
     - 19,188 to 19,190
     - 84.5%, 88.9%
     - 21,484
     - 90%
   * - 9
     - 85.3% (1,713,968 of 2,010,036)
     - 20, 296,050 (190,063)
     - 21,834 to 21,836
     - 86.1%, 90.1%
     - 21,168
     - 90%

Each epoch has about 2.01 million reads. The first epoch served 23 of its
1,964,402 reads from near. Unlike the run with one host, the eight hosts stay
limited by copies to the end, at about 2,700 pages a host an epoch.

No run demoted a page, and no host had more than 10 reads of moving pages in
the ninth epoch. The loss is almost all in pages that were not chosen, and the
split of the last epoch is as follows, in points of host 0's reads.

.. list-table:: Loss split at the end of the ninth epoch
   :header-rows: 1

   * - Run
     - Outside the quota
     - Count loss
     - Choice loss
   * - Large build, one host
     - 6.3
     - 3.7
     - 4.3
   * - Large build, eight hosts (mean of the hosts)
     - 6.3
     - 3.6
     - 4.0
   * - Small build, two hosts, 2^18
     - 6.3
     - 12.7
     - 6.6
   * - Small build, two hosts, 2^19
     - 6.3
     - 6.5
     - 5.1

The count of pages moved is set by copy supply. From the second epoch on, the
best candidate of each host waited with the flight table full for 78 to 82%
of the cycles of each epoch on the large build (epochs 2 to 6, falling to 50%,
3% and 0.1% in epochs 7 to 9) and for 92% of every epoch on the small build. The
large build moved about 2,800 pages an epoch, 68% of what its two far
channels could read at the class limit of one transfer every two cycles. The
small build moved about 1,980 an epoch for its two hosts together, 97% of what
its single near channel can write at that limit, so eight epochs of 2^18
cycles cannot move more than about 8,200 pages a host (81.3% of reads with a
perfect choice).
With the copies no longer the limit, the last epochs of the large build
promoted about one page per far sample, so their supply of candidates, and not
the choice among them, set the pace.

The first epoch costs one epoch of promotions, about 2,800 pages on the large
build with one host (about 1 point) and 1,000 pages a host on the small build
(1.1 points).

The largest loss is the count of pages moved, that is copy supply. On the
small build it is the class limit of the near channel, which only a class
rate above one transfer every two cycles per direction would lift. On the
large build the copies were held back by the copy buffer, as *Copy supply*
below describes. A starting threshold for the first epoch adds one epoch of
promotions for about a point. Counts kept across epochs with a decay, or a
higher sample rate, would reduce the choice loss and raise the supply of
candidates in the last epochs.

Copy supply
^^^^^^^^^^^

The testbench probe of the Zipf test (``+copy_probe=CYCLES``) follows every
slot from its request to its free state, and prints per window where the slot
cycles went, what stopped each slot that still had tokens to send, and the
copy reads and writes of every channel. On the large build with a single
output stage per copy buffer part, a slot lived about 1,450 cycles, of which
580 to 790 passed before its first token and about 430 after its last. A
slot with tokens left had no copy buffer reservation in 76 to 89% of its
cycles. Lines spent about 126 cycles in the far read, as expected, but 175 to
260 cycles in the buffer before their write completed. In a run of the probe
with one host, each near channel took only 0.34 copy writes a cycle of the 0.5
its class allows, and was idle in 36% of the cycles while a far part held a
line for the other near channel at its head.
The limiter was therefore the head of each far part: the lines of a page all
go to one destination, and when both far parts led with lines for the same
near channel, the other channel waited. The bank (installs, commits and the
gap kept for hosts) and the class read limiter were not the limit.

Each RAM of a part now has its own output stage, and lines are placed by
destination (*Copy buffer*). The figures below are from the same seeds
before and after that change, and the After column is of the final
placement rules. A first version placed every line in the RAM of its
destination unless that RAM was full, and copied 0.86 lines a cycle in the
short run.

.. list-table:: Copy supply before and after the second output stage
   :header-rows: 1

   * - Run (make target)
     - Measure
     - Before
     - After
   * - ``make perf PERF_TESTS=gx_top_zipf_short_large`` (eight hosts, epochs
       of 2^18 cycles, two epochs of warm-up)
     - copy reads a cycle on both far channels together, last seven windows
       of 65,536 cycles; promotions of all hosts in epochs 2 and 3; served
       from near in epoch 3
     - 0.70; 2,913 and 2,850; 51.7%
     - 0.81; 3,276 and 3,327; 52.3%
   * - ``make perf PERF_TESTS=gx_top_zipf_full_one_large``
     - promotions in epochs 2 to 9; cycles of the epoch with the best
       candidate waiting on a full flight table (epochs 2 to 4); served from
       near in epoch 9
     - 2,804 to 2,853 up to epoch 6, then 2,764, 2,524, 2,154; 82, 82, 82%;
       85.7% (21,581 near pages)
     - 3,448, 3,374, 3,183, 2,921, 2,729, 2,507, 2,297, 2,137; 75, 58, 14%;
       85.5% (22,604 near pages)
   * - ``make perf PERF_TESTS=gx_top_zipf_full_one_large SEED=11``
     - served from near in epoch 9
     - 84.9%
     - 86.0%
   * - ``make perf PERF_TESTS=gx_top_zipf_full_small``
     - promotions of both hosts an epoch; served from near in epoch 9
     - about 1,980; 73.7%
     - about 1,980; 73.9%
   * - ``make perf PERF_TESTS=gx_top_zipf_full_small_epoch19``
     - served from near in epoch 9
     - 81.3%
     - 81.4%
   * - ``make test TESTS=gx_top_zipf_large`` (two hosts of 1,024 pages),
       final placement rules
     - served from near in the measured epoch
     - 88.6% (7,251 of 8,180)
     - 88.1% (7,212 of 8,187)

With one host, the copies keep up with the candidates from the fourth epoch
on, and the served share is then set by the choice and the supply of
candidates, so it moves by 0.2 point down with the listed seed and 1.1
points up with ``SEED=11``, which now meets the target. The small build has one near
channel, so its parts never had a line for another port, and its figures are
unchanged. The reduced test is not limited by copies, and lost 0.5 point with
the changed timing.

In the short eight-host run the slots now live about 1,260 cycles, lines spend
93 to 120 cycles in the buffer, and the near channels take 0.40 copy writes a
cycle each. A slot with tokens left now waits for a reservation in 48% of its
cycles and for a bank that is not ready for its host in 37%, so the bank's
migration path is the next limit. The eight-host run at full size
(``gx_top_zipf_full_large``, about two hours) was not repeated after the
change, so the table of its epochs above is of the single output stage.

Channel
-------

The top 32 tracker IDs of a channel belong to class traffic, split between
table and list traffic and copies, and hosts share the other 224. The hazard
check compares the host and a 12-bit fold of the line address, so a collision
of two lines only delays a head. Only one class transfer per direction waits
for acceptance at a time. Room in the copy-read queue rotates between hosts, so
a host whose only waiting head is a token is not starved.

Completions leave the channel on two ports, one for reads and one for writes,
so a channel that issues a read and a write in every cycle also frees two
trackers in every cycle. Each host's egress takes one completion per channel
and cycle, so the two ports never address the same host in one cycle, and the
read port picks its host first. A host that took a completion is presented
again in the next cycle only when no other host waits on that port, because
its egress may not be ready right after a take. The channel drives one
completion bus per host, and the data of every bus comes from the read port.

The AXI port queues two addresses per direction and six write data beats.
A W beat is offered as soon as its data is queued, in address order, and never
waits for the handshake of its address, because a subordinate may wait for
``WVALID`` before it raises ``AWREADY``. The four extra data beats keep write
addresses issuing while the subordinate takes data more slowly than
addresses.

The rate counters of *Channel sharing* in the interface specification are kept
by ``gx_rate_tier``, one instance in the arbiter of each remap bank and one in
each host arbiter of a channel (reads and writes). The upper tier is the set of
hosts within their rate that have an eligible head. The arbiter runs over that
set when it is not empty, and over every host with an eligible head otherwise.
A charge is registered in the cycle after the grant and reaches the counter in
the cycle after that, and the comparison with W is registered with the counter,
so the tier of a host lags its grants by two cycles. A refunded grant returns
its rate charge only. The deficit round robin keeps the cost of a cancelled
grant, so a host whose heads are cancelled again and again cannot hold the
turn. A host's queue at a bank is empty when it has no request and no fill,
replay or retry waiting, and at a channel when none of its sub-queues holds an
entry.

Each direction's share limiter keeps a level that gains ``CLASS_SHARE`` in
every cycle and pays 4,096 for every transfer that the subordinate accepts.
The level is capped below one transfer, so the class issues evenly and never
in a burst. The limiter also counts the transfers of the trailing window in 17
buckets of 256 cycles. When ``CLASS_SHARE`` is lowered, every bucket that holds
a transfer from before the cut is marked, and while a marked bucket is left
the class issues only while the buckets sum to less than the new share less
one. A bucket loses its mark when it is cleared for reuse, at most 4,352
cycles after the cut, and from then on the level alone keeps every window
within the share. An earlier hold of a fixed 4,352 cycles also counted the
transfers paced at the new share, so near its end it stopped the class for up
to a bucket although no old transfer was left in the window.

The class queue holds table reads in one queue of two entries per host, filled
from the walker ports one read per cycle, and list reads, list writes,
write-backs and copies in queues of their own. The host of the next charged read
is picked by the tiers of the channel's read arbiter, over its table reads and
the copy read at the head of the copy-read queue when that copy is of its
page. Within the host, a copy of a line with a held write goes first. The
class charges its table reads and copy transfers to their hosts' counters, and
a copy write finds its host from its slot.

A copy read or copy write that finds no free class copy tracker takes the
tracker that the pool holds ready for the host side of the same direction. The
pool counts such trackers like those of a host without a reservation, so a copy
takes one only when the pool holds two beyond every host's unused
``HOST_TRACKER_MIN``. Two are needed because the other direction may give its
tracker to a host on the last room in the same cycle. A copy write yields the
write side to a dropped host half. When no copy runs, the host allocation is
unchanged.

.. list-table:: Copies on pool trackers
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Behaviour
   * - Address queues
     - Each entry carries a class bit, and the share limiter is paid for
       class entries only, whatever their ID.
   * - Responses
     - The pool marks the trackers that copies hold and looks up the bit for
       every accepted beat, one cycle ahead of the registered response. A
       marked response goes to the class and never to the host trackers.
   * - Class state
     - The class keeps the kind and source of each pool tracker that a copy
       holds, and a done bit per pool tracker for its write responses. Class
       write responses are sent first.
   * - Return
     - A pool tracker goes back to the free list when its class response is
       sent. The free list takes a host and a copy tracker in one cycle.

Copy buffer
-----------

The copy buffer is split per source channel. Each part holds 128 lines for a
far channel and 64 for a near channel in the large and small builds
(``copy_lines_far`` and ``copy_lines_near`` of the configuration), on two
single-port RAMs of half that depth. Each part takes one line in and can give
one line out of each RAM in every cycle.

A slot reserves a line of its source channel's part before it sends a token,
so the copy reads in flight on a channel never exceed the lines of its part. A
slot holds at most two unused reservations, and each part grants one per
cycle to the oldest slot that asks, by the order of allocation. A line is released when it is read out of
its RAM into the output stage, or when its read returns an error or is
dropped, or when an aborted slot gives back an unused reservation.

The part depth is set by the lifetime of a reservation, which runs from its
grant until its line leaves the RAM. Without any wait, the lifetime is the sum
of these steps:

.. list-table:: Reservation lifetime without waits
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Far (cycles)
     - Near (cycles)
   * - Grant to the token at the translation stage
     - 3
     - 3
   * - Token to the AR handshake (sub-queue, copy-read queue, class issue)
     - 9
     - 9
   * - AR to the last R beat, the round trip R of the tier
     - 120
     - 40
   * - R beat to the RAM write, and the write to the read into the output
       stage
     - 5
     - 5
   * - Total
     - 137
     - 57

R is the round trip that the specification gives for each tier (about
300 ns far, 120 cycles at 400 MHz, and about 40 cycles near). A
``CLASS_SHARE`` above 2048 acts as 2048, so the largest rate of copy reads on
one channel is 0.5 lines per cycle. A far part then needs 69 reservations and
a near part 29 at any time, before any token waits for the share limiter or
any line waits for its destination port. A far part of 64 lines was short of
that, and at share 2048 ``copy_rate_large`` (``make test``) found it without a
free line in 42% of the cycles. The far part has 128 lines, which covers a
lifetime of 256 cycles at that rate, so tokens and lines can wait 119 cycles
in all beyond the round trip before copies slow down. The near part has 64
lines, which covers 128 cycles. The memory model of the testbench answers far reads
in 126 cycles at the AXI port, which lengthens the far lifetime to about 143
cycles and still leaves more than 100 cycles of margin.

Both depths are powers of two, so the ring indices wrap without a compare
against a partial depth. A far part's RAMs are 64 x 512 and a near part's
32 x 512. The macro wrapper tiles either with 25 macros of 64 x 21, the same
as the 32- and 12-word RAMs that they replace, so the larger parts cost no
macro area and only the flops of their tags (10 bits a line). With
``make synth SYNTH_TOP=gx_migrate`` the engine of the large build takes 200
macros at either depth and 11,785 registers against 9,455, and it meets the
clock by the layout estimate. The second output stage of each part
(*Copy buffer RAM choice* below) adds a held line and its tag to every part.
With it the engine of the large build takes 14,213 registers against 11,785
and 77,739 cells, and meets the clock with 45 ps to spare by the layout
estimate (``make synth SYNTH_TOP=gx_migrate``). The layout build keeps parts of 8 and 4 lines in
flops, because its slots, trackers and test traffic do not need more and
``make pnr`` must keep fitting. By ``make synth SYNTH_TOP=gx_top_layout
SYNTH_FILES=syn/gx_top_layout.f`` its area grew by 0.1% with the changes to
the engine and the share limiter.

The two RAMs are not interleaved by the line number of the page, because read
data returns out of order and two lines of one RAM could then arrive and leave
in the same cycle. Instead each RAM is a ring with its own pointers, fill
count and output stage, and the lines of a page may leave in any order.
Placement follows the destination where the other tier has two channels, as
it has for both tiers in the large build:

.. list-table:: Copy buffer RAM choice
   :header-rows: 1
   :widths: 30 70

   * - Case
     - RAM used
   * - Other tier with two channels
     - The RAM of the line's destination (the first for the even channel of
       that tier)
   * - Other tier with one channel
     - The RAM with fewer lines (the first on a tie)
   * - The chosen RAM is full
     - The other RAM
   * - The chosen RAM has a read due, the other has none and has room, and
       the other is empty or its last line has the same destination (or the
       other tier has one channel)
     - The other RAM

Because a line arrives only with a reservation, the two RAMs never hold more
than the part's lines, so one of them always has room. A RAM that is written
in a cycle is not read in it, and its output stage waits for the next cycle.
The last rule keeps a run of lines for one destination, such as a single page
copied alone, from holding back the reads of its RAM, while each ring still
keeps to one destination when both are in use. Without the rule, the pins of
the set-up of ``gx_top_isolation_large``, which copy one page at a time, took
910 cycles longer than with a single output stage per part. With the rule
placed without the destination check, the eight-host run of *Copy supply*
copied 0.80 lines a cycle, against 0.86 with no rule and 0.81 with it.

A line of an aborted slot is dropped at the head of its ring without a RAM
read, one line per part and cycle.

Read data is valid only in the cycle after the read. Each output stage
therefore presents the RAM data in that cycle and copies it into a hold
register when the destination port does not take it. A RAM is read only when
its output stage will be empty in the next cycle, so at most two lines (one
from the RAM, one held) wait at each stage, and a stage gives a line every
cycle while the port takes one every cycle. Each destination channel takes
copy writes from the output stages of every part round robin, and keeps the
stage it picked until the write is taken.

With a single output per part, both far parts of the large build often held a
line for the same near channel at their heads while the other near channel
had nothing to write, because a page's lines all go to one destination. The
buffers then filled, reservations ran out and copy reads stopped
(*Zipf reads at full size* gives the figures). Placing by destination puts
the lines of each near channel in their own ring, so a line for one port no
longer waits behind a line for the other.

The class keeps 16 trackers per channel for copies, for reads and writes
together. They cover the default share at the far round trip. Copies above
them take trackers from the shared pool, as described in *Channel*.

Line compressor and decompressor
--------------------------------

Compressor
~~~~~~~~~~

The line compressor (``gx_comp_encode``) sits in the copy path of a
compressing demotion, between the output stage of the copy buffer and the
write port of the far channel. It takes one line per cycle and gives the slot
of each line, in order, three cycles later. The code is chosen as *Line codes*
of the interface guide specifies. The unit is not yet connected in any build.

.. list-table:: Line compressor ports
   :header-rows: 1
   :widths: 22 10 18 50

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - Clock, and reset that is asserted low
   * - ``in_valid``
     - in
     - 1
     - A line is offered
   * - ``in_ready``
     - out
     - 1
     - The unit takes the offered line in this cycle
   * - ``in_line``
     - in
     - ``GX_DATA_W`` (512)
     - The whole line, with 64-bit word i in bits ``[64i+63:64i]``
   * - ``in_side``
     - in
     - ``SIDE_W``
     - Sideband of the line (for example slot, line number and attempt), which
       is passed through unchanged
   * - ``out_valid``
     - out
     - 1
     - A slot is offered
   * - ``out_ready``
     - in
     - 1
     - The far write takes the offered slot in this cycle
   * - ``out_fits``
     - out
     - 1
     - Some code fits the line
   * - ``out_code``
     - out
     - 4
     - The code of the slot (0 to 4), for status counts
   * - ``out_slot``
     - out
     - 256
     - The slot, with the code in bits 255:252 and every unused payload bit 0
   * - ``out_side``
     - out
     - ``SIDE_W``
     - ``in_side`` of the line

When no code fits the line, ``out_fits`` is low and ``out_code`` and
``out_slot`` are 0. The copy path must then end the attempt instead of writing
the slot.

The pipeline has three register stages, and every output is driven by the
last one:

.. list-table:: Line compressor stages
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work registered at its end
   * - 1
     - The line, the zero and repeat checks, and for each base-delta code the
       words that fit the zero base (M)
   * - 2
     - For each base-delta code the base B, the delta of every word and
       whether the code fits
   * - 3
     - The lowest code that fits, the slot, the code and the fit flag

A stage takes the line of the stage before it when it is empty or when its own
line moves on in the same cycle, so the unit takes one line every cycle while
``out_ready`` is high, and it holds up to three lines while ``out_ready`` is
low. ``in_ready`` therefore depends on ``out_ready`` in the same cycle, through
a gate per stage. The valid flags are reset, and the data registers are not.

Stage 2 does not subtract B from each word with a carry chain, which missed
the clock by 212 ps. The bits of a difference above its delta must all be 0 or
all be 1, and each bit of such a sum is compared with the carry that the bit
below would have to give, which takes a few gates for any width. Only the delta
itself is a subtraction, of 8 or 16 bits. An assertion checks this test
against a plain subtraction in every cycle of simulation.

By ``make synth SYNTH_TOP=gx_comp_encode SYNTH_FILES=rtl/gx_comp_encode.f``
the unit takes 13,835 cells, 1,367 of them registers, and 1,465 um2, and it
meets the 2.5 ns clock at the slow corner by the layout estimate. Synthesis
trades the spare time for area, so the slack that it reports is small (2 ps),
and 134 ps remain on the netlist before buffering.
Decompressor
~~~~~~~~~~~~

``gx_comp_decode`` turns the slot of a compressed line into the 64-byte line
(*Line codes* in the interface specification). It is combinational and has no
clock, so it sits in the stage of the far channel's R path that starts at the
registered R beat and ends at the tracker buffer, the completion hold register
and the class response register. That stage holds little other logic, so the
decode adds no cycle and a read of a compressed page keeps the four-cycle
response path.

.. list-table:: Decompressor ports
   :header-rows: 1
   :widths: 18 10 10 62

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``beat``
     - in
     - 512
     - The registered R beat
   * - ``half``
     - in
     - 1
     - Line number L mod 2. The slot is bits 255:0 of the beat when clear
       and bits 511:256 when set.
   * - ``compressed``
     - in
     - 1
     - Set when the beat comes from a compressed frame. When clear, ``line``
       is the beat unchanged and ``half`` is ignored.
   * - ``line``
     - out
     - 512
     - The decoded line, 64-bit word i in bits [64i+63:64i]

The unit takes the whole beat and the half rather than the slot, and it
passes an uncompressed beat through, because the stage needs that choice
anyway. Inside the unit the pass-through is one more input of the final
select by code, where a mux behind the unit would add a level. ``half`` and
``compressed`` should be registered with the beat, looked up by the R ID at
the channel input, because each of them drives 256 selects and their buffer
tree is the first part of the longest path.

The decoder reads every code from the same slot in parallel. Each base-delta
code has its own adders, one per word, of the base or zero (by the word's mask
bit) and the sign-extended delta. A select by code then picks the line, and
codes 5 to 15 give a zero line like ``ZERO``. Payload bits that no field of the
code names do not reach the output.

The decoder was timed alone between input and output registers
(``gx_comp_decode_timing`` in ``syn/``) with ``make synth
SYNTH_TOP=gx_comp_decode_timing SYNTH_FILES=syn/gx_comp_decode_timing.f``, at
the slow corner. At the stated clock synthesis spends the spare time on area
and builds ripple adders, so that run says little about depth. A second run
with the period cut to 900 ps shows what the decode needs when it is built for
speed. The runs at 900 and 700 ps used a copy of the constraints with the
period changed and have no make target. The wrapper's 1,026 registers take 299.2 um2 of each area.

.. list-table:: Decompressor timing
   :header-rows: 1
   :widths: 16 14 16 27 27

   * - Clock
     - Cells
     - Area (um2)
     - Worst slack, layout estimate
     - Worst slack, unbuffered
   * - 2,500 ps
     - 8,237
     - 915.0
     - 5 ps
     - -80 ps
   * - 900 ps
     - 10,996
     - 1,116.8
     - 5 ps
     - -1 ps
   * - 700 ps
     - 12,472
     - 1,225.2
     - -202 ps
     - -409 ps

The decode therefore takes about 870 ps from the clock edge, of which about
200 ps is the buffer tree of ``half``. In ``make synth SYNTH_TOP=gx_chan`` the
paths that start at the registered R beat end at the tracker buffer's write
data with 2,153 ps of slack, at the completion hold register with 2,344 ps and
at the class response register with 2,352 ps (unbuffered, by a timing of that
netlist from the beat registers). The stage can thus take the decode and its
fan-out with more than 1 ns to spare.

RAMs
----

Every array over 4,096 bits sits behind ``gx_ram_1p`` or ``gx_ram_1r1w``, which
map it to the PDK's macros in synthesis. A wrapper adds no register of the
RAM's width. Read data is valid in the cycle after the read and only then, so a
user that needs it later registers it in its own pipeline. A two-port RAM is
never read at an address in the cycle in which that address is written, and the
wrapper asserts it. Single-port macros are used wherever the access pattern
allows one access per cycle, and two-port register files only where a read and
a write must happen in the same cycle.

The macro wrappers tile an array with the PDK size of least area and keep only
the row of the last read, which selects the tile row at the output. The flop
model of each wrapper makes the read data unknown (x) after every cycle without
a read, as the macro models do, so a user that relies on a held output fails
its tests in the four-state simulator. Synthesis still builds a flop array with
a held output, so the netlist of an array below the macro size is unchanged.

The arrays of the host ports and the channels that go on macros are these, with
the sizes of the large build:

.. list-table:: Arrays on macros
   :header-rows: 1
   :widths: 30 15 15 40

   * - Array
     - Words x bits
     - Ports
     - Reason for the ports
   * - Write-data buffer, one per host
     - 256 x 576
     - 1R1W
     - A host write is stored in the cycle that a channel reads an earlier one.
   * - Read-return buffer, one per host
     - 256 x 512
     - 1R1W
     - A completion is stored in the cycle that an earlier one is sent.
   * - Tracker read data, one per channel
     - 224 x 512
     - 1R1W
     - A read beat is stored in the cycle that an earlier completion is read.
   * - Tracker addresses, two per channel
     - 224 x 38
     - 1R1W
     - An allocation is written in the cycle of an error read.
   * - Copy buffer, two per source channel
     - 64 or 32 x 512
     - 1P
     - One line is written or read per RAM and cycle.
   * - Sub-queue bodies, two per channel and bank
     - 128 x 74
     - 1R1W
     - An append is stored in the cycle that a pop reads an earlier entry.

A tracker completion that the egress holds off keeps its data in the register
that also carries bypassed read data.
The two host port buffers take 34 register-file macros of 128 x 64 bits per
host (18 for write data, 16 for read data), 272 in the large build. The egress
response queue (256 words of 11 bits per host) stays in flops, because it takes
two writes a cycle and holds fewer than 4,096 bits.
The sub-queue bodies take four macros of 128 x 64 bits per bank, 16 per
channel and 64 in the large build. The bodies of the small build (32 words)
and of the layout build (2 words) stay in flops.

Free frames
-----------

A free stack spills 16 entries at 40 and fills below 16. Frees released from
the deferred-free queue stop at 64 entries less one per migration slot (48 in
the large and small builds, 60 in the layout build), which keeps room for one
returned frame per migration slot, because a return cannot be refused. List lines in
near memory pass a write buffer of four lines, which serves reads of lines
whose write is still in flight and keeps one write of a line in flight at a
time.

Configuration
-------------

Every build is made from one value of the configuration struct ``gx_cfg_t``
in ``rtl/gx_pkg.sv``. ``gx_top`` instantiates ``gx_cfg_check``, which stops
elaboration with a message for any field outside the range given below, in
the simulator, in Verilator and in slang alike. Verilator reports the stop as
the warning ``USERFATAL``, so it stops there only without ``-Wno-fatal``.

A range comes from the width that carries the field, or from the structure
that uses it. Where no width limits a field, the range ends at the largest
value that a build or the test configuration below has simulated, and the
table says so. A field whose range holds a value that is not a power of two
was simulated at such a value.

.. list-table:: Configuration fields
   :header-rows: 1
   :widths: 16 24 14 7 7 7 25

   * - Field
     - Meaning
     - Range
     - Large
     - Small
     - Layout
     - Limited by
   * - ``hosts``
     - Host ports
     - 2 to 8
     - 8
     - 2
     - 2
     - The host field of a translated request is 3 bits. One host was never built.
   * - ``near_chans``
     - Near memory channels
     - 1 or 2
     - 2
     - 1
     - 1
     - Frames interleave over one or two channels of a tier.
   * - ``far_chans``
     - Far memory channels
     - 1 or 2
     - 2
     - 1
     - 1
     - As ``near_chans``.
   * - ``banks``
     - Remap banks
     - 1 or 4
     - 4
     - 4
     - 4
     - The bank hash folds three 2-bit fields of the table line.
   * - ``sets``
     - Remap cache sets per bank
     - Power of two, 2 to 256
     - 256
     - 64
     - 16
     - The set index is taken from the low bits of the table line.
   * - ``ways``
     - Remap cache ways
     - Power of two, 2 to 8
     - 8
     - 8
     - 4
     - The way select of the remap store.
   * - ``mshrs``
     - MSHRs per bank
     - 2 to 32
     - 32
     - 32
     - 4
     - The MSHR index is 5 bits.
   * - ``writebacks``
     - Write-back buffer entries per bank
     - 2 to 8
     - 8
     - 8
     - 2
     - The write-back buffer's own limit.
   * - ``slots``
     - Migration slots, the copies in flight
     - 2 to 16
     - 16
     - 16
     - 4
     - The slot field is 4 bits.
   * - ``trackers``
     - Trackers per channel
     - 8 to 256
     - 256
     - 256
     - 32
     - The tracker index is the AXI ID of 8 bits.
   * - ``table_trackers``
     - Trackers of a channel kept for table traffic
     - 2 to 16
     - 16
     - 16
     - 4
     - No width limits it, and larger values were not simulated. ``table_trackers`` and ``copy_trackers`` must leave at least two trackers to the hosts.
   * - ``copy_trackers``
     - Trackers of a channel kept for copies
     - 2 to 16
     - 16
     - 16
     - 4
     - As ``table_trackers``.
   * - ``extents``
     - Address extents per host
     - 1 to 8
     - 8
     - 8
     - 2
     - The register map has room for eight.
   * - ``candidates``
     - Hot candidates per host
     - Power of two, 2 to 64
     - 64
     - 64
     - 8
     - The hot table sorts in a power-of-two tree and reads by a 6-bit index. 48 is refused by the hot table.
   * - ``ingress_depth``
     - Request queue entries per host
     - 2 to 16
     - 16
     - 16
     - 4
     - No width limits it, and larger values were not simulated.
   * - ``wdb_entries``
     - Write-data rows per host (256 gives one row per tag)
     - 2 to 256
     - 256
     - 256
     - 8
     - Below 256, ``wdb_entries`` plus ``ingress_depth`` must fit the 8-bit row index.
   * - ``rsp_entries``
     - Read-return rows per host (256 gives one row per tag)
     - 4 to 256
     - 256
     - 256
     - 16
     - The egress response queue needs at least two slots, and 4 is the smallest value built.
   * - ``bank_queue_depth``
     - Entries of a host's queue at a bank
     - 2 to 8
     - 8
     - 8
     - 4
     - No width limits it, and larger values were not simulated.
   * - ``xq_depth``
     - Entries of a translated sub-queue
     - 2 to 14
     - 14
     - 14
     - 4
     - 14 is the largest value simulated. *Translated sub-queues* gives the
       loop that sets the builds' value.
   * - ``class_depth``
     - Copy-read tokens queued at a channel
     - 2 to 6
     - 4
     - 4
     - 2
     - No width limits it, and larger values were not simulated.
   * - ``copy_lines_near``
     - Copy buffer lines of a near source channel
     - Even, 2 to 64
     - 64
     - 64
     - 4
     - Each part is split over two RAMs of half its lines.
   * - ``copy_lines_far``
     - Copy buffer lines of a far source channel
     - Even, 2 to 128
     - 128
     - 128
     - 8
     - As ``copy_lines_near``.
   * - ``write_queue_depth``
     - Line writes in a bank's write queue
     - 2 to 4
     - 4
     - 4
     - 4
     - Every entry is compared with each lookup, and larger values were not simulated.
   * - ``stack_top``
     - Entries of a free stack held on chip
     - 64
     - 64
     - 64
     - 64
     - A stack spills 16 entries at 40 and keeps room for one returned frame
       per migration slot, which no smaller power of two allows.
   * - ``dfq_top``
     - Entries of the deferred-free queue held on chip
     - 32
     - 32
     - 32
     - 32
     - The queue reads lines back into a head of two lines, which no smaller
       power of two holds.
   * - ``pin_entries``
     - Entries of the pin table
     - 2 to 64
     - 64
     - 64
     - 8
     - No width limits it, and larger values were not simulated.
   * - ``cmd_depth``
     - Entries of the command and completion queues
     - 2 to 255
     - 8
     - 8
     - 2
     - ``QUEUE_STATUS`` reports the free commands and the completions in 8-bit fields.
   * - ``fault_depth``
     - Entries of the fault log
     - 2 to 255
     - 32
     - 32
     - 4
     - ``QUEUE_STATUS`` reports the fault count in an 8-bit field.
   * - ``sketch_rows``
     - Rows of the hot-page sketch
     - 1 to 4
     - 4
     - 4
     - 2
     - No width limits it, and larger values were not simulated.
   * - ``sketch_cols``
     - Columns of each sketch row
     - Power of two, 4 to 1024
     - 1024
     - 1024
     - 64
     - The column is a slice of the page number.
   * - ``cold_candidates``
     - Cold candidates per host
     - 2 to 16
     - 16
     - 16
     - 4
     - No width limits it, and larger values were not simulated.

You can try another value on the test top ``gx_top_odd`` (``dv/tb/top_odd.f``),
which is not a product build. Its configuration, ``GX_TB_CFG_ODD`` in
``dv/tb/gx_tb_cfg_pkg.sv``, uses 3 hosts, 24 MSHRs, 6 write-back entries, 12
slots, 240 trackers with 12 for tables and 12 for copies, 5 extents, request
queues of 12, bank queues of 6, copy-read token queues of 6, copy buffers of 20
and 40 lines, write queues of 3, 48 pin entries, 6 commands, 12 fault entries,
3 sketch rows and 12 cold candidates. The translated sub-queues stay at 8
entries because of the stall at 12, and the hot candidates stay at 64 because
the hot table takes only powers of two. ``gx_top_main_odd`` and
``gx_top_random_odd`` of ``make test`` run on it.

