Groix-MTC interface specification
=================================

Groix-MTC sits behind the link-port controllers of a memory pooling switch.
It accepts 64-byte line reads and writes from up to eight hosts, translates
each host physical address (HPA) to a frame in the near or the far memory
tier, issues the access on one of the AXI4 memory channels and returns the
response to the host. It moves 4 KiB pages between the tiers while traffic
runs. This document specifies everything you can see at the ports and the
registers. The register map itself is in *Groix-MTC registers*.

Builds
------

The block is delivered as three builds of one configuration struct. The
layout build keeps every unit of the large build at small sizes.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - Top module
     - Hosts
     - Near channels
     - Far channels
   * - Large
     - ``gx_top_large``
     - 8
     - 2
     - 2
   * - Small
     - ``gx_top_small``
     - 2
     - 1
     - 1
   * - Layout
     - ``gx_top_layout``
     - 2
     - 1
     - 1

The sizes that you see at the ports and registers depend on the build.

.. list-table:: Sizes by build
   :header-rows: 1

   * - Size
     - Large
     - Small
     - Layout
   * - Request credits per host
     - 16
     - 16
     - 4
   * - Migration slots
     - 16
     - 16
     - 4
   * - Host trackers per channel
     - 224
     - 224
     - 24
   * - Copy trackers per channel
     - 16
     - 16
     - 4
   * - Copy buffer lines per far source channel
     - 128
     - 128
     - 8
   * - Copy buffer lines per near source channel
     - 64
     - 64
     - 4
   * - Command queue and completion queue entries
     - 8
     - 8
     - 2
   * - Fault log entries
     - 32
     - 32
     - 4
   * - Pin table entries
     - 64
     - 64
     - 8
   * - Hot candidates per host
     - 64
     - 64
     - 8
   * - Sketch rows x columns per far channel
     - 4 x 1,024
     - 4 x 1,024
     - 2 x 64
   * - Cold candidates per host
     - 16
     - 16
     - 4
   * - Extents per host
     - 8
     - 8
     - 2
   * - Remap cache lines
     - 8,192
     - 2,048
     - 256

In the tables below, H is the number of hosts, NN the number of near channels
and NF the number of far channels of the build.

Ports
-----

One clock runs the whole block, host ports and channels included.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz nominal
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, deasserted synchronously to ``clk``
   * - ``host_req_valid[h]``
     - in
     - H
     - Host h presents a request this cycle
   * - ``host_req[h]``
     - in
     - H x ``gx_host_req_t``
     - Request: ``op``, ``tag``, ``line_addr``, ``strb``, ``data``
   * - ``host_req_credit[h]``
     - out
     - H
     - One request credit returned to host h
   * - ``host_rsp_valid[h]``
     - out
     - H
     - A response to host h this cycle
   * - ``host_rsp[h]``
     - out
     - H x ``gx_host_rsp_t``
     - Response: ``op``, ``tag``, ``status``, ``data``
   * - ``host_rsp_credit[h]``
     - in
     - H
     - One response credit given by host h
   * - ``flush_req[h]``
     - in
     - H
     - Flush request of host port h (level)
   * - ``flush_done[h]``
     - out
     - H
     - Host port h has nothing outstanding while flushing (level)
   * - ``near_axi_req[n]``, ``near_axi_rsp[n]``
     - out, in
     - NN x AXI4
     - Near-tier AXI4 managers
   * - ``far_axi_req[n]``, ``far_axi_rsp[n]``
     - out, in
     - NF x AXI4
     - Far-tier AXI4 managers
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 16, 1, 1, 1, 32, 4, 3
     - APB4 completer inputs
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 completer outputs
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level

The host and AXI4 structs are type parameters of ``gx_top`` with the defaults
of ``gx_pkg``: ``gx_host_req_t``, ``gx_host_rsp_t``, ``gx_axi_req_t`` and
``gx_axi_rsp_t``.

Reset
-----

``rst_n`` resets the whole block. While it is low, and in the first cycle after
it rises (the cycle that ends with the first rising edge of ``clk`` at which
``rst_n`` is sampled high), no port accepts a transfer: no request credit is returned, no
response is sent, no AXI valid is raised, ``r_ready`` and ``b_ready`` are low
and ``pready`` is low. A request presented in that time is ignored and is not
logged.

AXI4 requires both ends of an interface to be reset together. You must
therefore reset the memory subordinates and the host link controllers with the
block, from the same ``rst_n``. A response that arrives for a transaction
issued before the reset is a protocol error of the system, not a case the block
handles.

A reset loses the remap cache, the free-frame lists, the migration slots, the
command, completion and fault queues and every register value. After a reset
you must program the block and run table-init again (see `Configuration
sequence`_).

Host ports
----------

Each host port carries 64-byte line reads and writes. A request names a line by
``line_addr``, which is HPA[51:6].

.. list-table:: Host request fields (``gx_host_req_t``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 1
     - 0 read, 1 write
   * - ``tag``
     - 8
     - Tag, returned in the response
   * - ``line_addr``
     - 46
     - HPA[51:6]
   * - ``strb``
     - 64
     - Byte enables of a write, bit i for byte i of the line
   * - ``data``
     - 512
     - Write data, byte i in bits [8i+7:8i]

.. list-table:: Host response fields (``gx_host_rsp_t``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 1
     - The request's ``op``
   * - ``tag``
     - 8
     - The request's tag
   * - ``status``
     - 2
     - 0 OKAY, 1 MEM_ERROR, 2 ADDR_ERROR
   * - ``data``
     - 512
     - Read data of an OKAY read, zero otherwise

Request credits
   The host may present a request only while it holds a request credit, and
   each request uses one. The host holds none after reset. The block returns
   the request credits of its build (see `Builds`_) to each host, one
   ``host_req_credit`` pulse per cycle, starting in the second cycle after
   reset. A credit may be used in the cycle its pulse is seen. Afterwards every accepted request returns its credit once it has left
   the port's request queue. At most one request is accepted per cycle per
   port.

Tags
   A tag is outstanding from the cycle in which its request is accepted up
   to, but not including, the cycle in which its response is sent
   (``host_rsp_valid`` high) or dropped by a flush, and a host may have all 256
   tags outstanding. A request that reuses a tag in the cycle in which that
   tag's response is sent is therefore accepted. Every tag of a port is free
   while its ``flush_done`` is high. A request whose tag is outstanding is
   dropped: it gets no response, it is not executed, and a ``TAG_BUSY`` fault
   is logged. Its credit is returned.

Dropped requests
   A request presented without a credit is dropped with a ``NO_CREDIT`` fault
   and returns no credit. A request presented while ``flush_req`` is high is
   dropped with a ``FLUSHING`` fault and returns no credit. A dropped request
   never reaches memory and never gets a response. A request that breaks more
   than one rule is logged once, as ``FLUSHING`` before ``NO_CREDIT`` before
   ``TAG_BUSY``.

Responses and response credits
   The block sends a response only while it holds a response credit, and each
   response uses one. The block holds none after reset, so the host must give
   its response credits with ``host_rsp_credit`` pulses (one credit each). A
   credit can be used from the cycle after its pulse, and the host must never
   hold more than 256 response credits at the block. At most one response is
   sent per cycle per port. Responses return in any order.
   Every accepted request gets exactly one response. A write is answered after
   all of its memory writes have completed. A read is answered with the data of
   the line as the ordering rules below define it. Every read answered
   ``OKAY`` makes a single-beat AXI read of its own.

Write data
   A write with a partial strobe changes only the enabled bytes of the line. A
   write with no enabled byte is still issued to memory, as an AXI write with
   every strobe clear.

Credit stall
   When a response has waited for a response credit longer than the
   ``CREDIT_TIMEOUT`` register (in cycles, 0 disables the check), a
   ``CREDIT_STALL`` fault is logged and the interrupt cause is set, once per
   stall. The port keeps waiting. Requests of that host that are already
   translated still complete in memory, because the block keeps room for every
   read's data, so a host that withholds credits does not hold the memory
   channels or the epoch advance of the other hosts.

Flush
   While ``flush_req[h]`` is high, new requests of host h are dropped with a
   ``FLUSHING`` fault and no request credits are returned. The requests
   already accepted run to completion, memory effects included, and their
   responses are dropped without using response credits. ``flush_done[h]`` is
   high while ``flush_req[h]`` is high and nothing of the port is
   outstanding. You must keep ``flush_req[h]`` high until ``flush_done[h]`` is
   high. A request credit or a response can still appear in the cycle
   ``flush_req[h]`` rises, but none after it, and response credits given during
   the flush are ignored. When you lower ``flush_req[h]``, both sides start
   again from zero credits: ``flush_done[h]`` falls in the next cycle, the block
   returns its request credits one per cycle from the third cycle, and the host
   must give its response credits again. A response credit given in the first
   cycle with ``flush_req[h]`` low counts. A migration of a page of host h
   carries on through a flush, unaffected.

Address translation and the firewall
------------------------------------

Each host has its own pool range (``HOST_POOL_BASE``, ``HOST_POOL_PAGES``,
with ``HOST_POOL_BASE`` a multiple of 16) and the extents of its build (see
`Builds`_). Extent k of host h maps HPA pages
``[EXT_BASE_PAGE, EXT_BASE_PAGE + EXT_PAGE_COUNT)`` to pool pages starting at ``EXT_POOL_PAGE``, where ``EXT_BASE_PAGE`` is the page
number held in ``EXT_BASE_PAGE_HI`` and ``EXT_BASE_PAGE_LO``. An extent with
``EXT_PAGE_COUNT`` of 0 is disabled.

A request of host h to HPA page a is translated as follows:

1. The first enabled extent with
   ``EXT_BASE_PAGE <= a < EXT_BASE_PAGE + EXT_PAGE_COUNT`` is taken, and the
   pool page is p = ``EXT_POOL_PAGE + (a - EXT_BASE_PAGE)``.
2. If no extent hits, or p lies outside the host's pool range, the request is
   answered with ``ADDR_ERROR``, a ``FIREWALL`` fault is logged with the line
   address, and memory is not accessed.
3. Otherwise entry p of the remap table gives the tier and the frame, and line
   HPA[11:6] of that frame is accessed.

Extents may overlap in the HPA space, and the lowest-numbered hit wins.
Software must give every host a pool range of its own. A change of an extent or
pool range register takes effect three cycles after the write, so change them
only while the host has no request in flight. Pages are never shared between
hosts, so no order between hosts is defined.

The remap table
---------------

The remap table holds one 32-bit entry per pool page, 16 entries per 64-byte
table line. Pool page p lives in table line p >> 4, entry p[3:0], in bits
[32k+31:32k] of the line for entry k.

.. list-table:: Remap table entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 28:0
     - ``frame``
     - Frame number within the tier
   * - 29
     - ``tier``
     - 0 near, 1 far
   * - 30
     - ``accessed``
     - Set when a request translates to a near frame
   * - 31
     - ``migrating``
     - Set while a migration of the page is in progress

The block caches table lines and writes changed lines back when it evicts
them, so the table in memory is current only for lines that are not cached.
Table-init writes entry p as (migrating 0, accessed 0, tier far, frame p) for
every pool page p below ``POOL_PAGES``.

Memory channels
---------------

Each channel is an AXI4 manager with 512-bit data, 44-bit addresses and 8-bit
IDs. Every transaction is a single 64-byte beat: ``len`` 0, ``size`` 6,
``burst`` INCR, ``lock``, ``cache`` and ``prot`` 0. ``qos`` is 1 for a
transfer of the traffic class (table, list and copy traffic) and 0 for a host
transfer, so that the memory and its monitors can tell them apart. A write
carries all byte strobes except a host write, which carries the host's
strobes. The ID is a tracker index of the channel, and IDs are reused only
after their response. A class transfer may use any ID. ``r_ready`` and ``b_ready`` are high at all times outside reset.
Write data beats follow the order of the write addresses. A beat may be
presented before its address, and the block never waits for ``AWREADY``
before it raises ``WVALID``, so a subordinate may hold either ready low until
it sees both.

.. list-table:: Traffic on the channels
   :header-rows: 1

   * - Traffic
     - Channels
     - Direction
   * - Host reads and writes
     - The channel of the page's frame
     - Read and write
   * - Remap table reads, write-backs and table-init writes
     - Near
     - Read and write
   * - Free-list and deferred-free lines
     - Near
     - Read and write
   * - Page copies
     - Read on the source frame's channel, write on the destination's
     - Read and write

Frame f of a tier with N channels of that tier lies on channel ``f mod N`` of
the tier at address ``(TIER_BASE + (f >> log2 N)) * 4096 + line * 64``, where
``TIER_BASE`` is the ``NEAR_BASE`` or ``FAR_BASE`` register (a page number).
Table line i lies on near channel ``i mod NN`` at address
``TABLE_BASE * 4096 + (i >> log2 NN) * 64``. The
near and far free-frame stacks and the deferred-free queue keep lines in near
memory at ``NEAR_STACK_BASE``, ``FAR_STACK_BASE`` and ``DFQ_BASE``, laid out
the same way as the table. A free-stack line holds 16 entries of 32 bits,
each a frame number in bits [28:0]. In the RTL of this release a deferred-free
line also holds 16 entries of 32 bits, each with the frame in bits [28:0], its
tier in bit 29 and its epoch in bits [31:30]. From the release that builds
compressed far pages, a deferred-free entry is 64 bits wide, eight to a line,
whether or not you configure compression (see `Frame lists`_).

You must keep frames out of the table and list regions, and keep the regions
apart. Each free-stack region needs one line per 16 frames of its tier. The
deferred-free region needs ``ceil((NEAR_FRAMES + FAR_FRAMES) / 16)`` lines in
this release, and ``ceil((NEAR_FRAMES + FAR_FRAMES + COMP_FRAMES) / 8)`` lines
from the release that builds compressed far pages.

An AXI response with ``SLVERR`` or ``DECERR`` is an error.

.. list-table:: Memory errors
   :header-rows: 1

   * - Error on
     - Result
   * - A host read or write
     - The host gets ``MEM_ERROR``, a ``HOST_MEM`` fault is logged
   * - A table read
     - Every request waiting on that table line gets ``MEM_ERROR``, the line is
       not cached, a ``TABLE_READ`` fault is logged. A request waits on the
       line when it reaches the translation stage of its bank while the miss
       of the line is open, from the miss that started the read until every
       request that joined the miss has been answered. A later request starts
       a new table read
   * - A table write-back
     - The line is put back in the cache, locked, and is never evicted again. A
       ``TABLE_WRITE`` fault is logged, the fatal status and its interrupt
       cause are set, no new migration starts, running migrations finish or
       abort, and host traffic continues. Once every way of a remap cache set
       holds a locked line, a miss in that set is answered as a failed table
       read of its line. A failed line that finds every way of its set
       already locked cannot be put back and is dropped. The changes it held
       are then lost, the ``TABLE_WRITE`` fault of its write-back is their
       only record, and a later miss on it is answered as a failed table read
   * - A table-init write
     - A ``TABLE_WRITE`` fault is logged, and the fatal status and its
       interrupt cause are set. Table-init still completes, and the content
       of the line is undefined
   * - A free-list or deferred-free line
     - A ``LIST`` fault is logged, the fatal status and its interrupt cause are
       set, no new migration starts, running migrations finish or abort, and
       host traffic continues
   * - A copy read or write
     - The migration is aborted, and one ``COPY`` fault is logged for it
       however many of its copy accesses fail

Configuration sequence
----------------------

After reset, every extent is disabled, so every host request is answered with
``ADDR_ERROR`` and no memory is accessed. To bring the block up:

1. Program ``TABLE_BASE``, ``NEAR_BASE``, ``FAR_BASE``, ``NEAR_STACK_BASE``,
   ``FAR_STACK_BASE``, ``DFQ_BASE``, ``POOL_PAGES``, ``NEAR_FRAMES`` and
   ``FAR_FRAMES``.
2. Start table-init with ``CTRL.TABLE_INIT`` and wait for ``STATUS.INIT_DONE``.
   If ``POOL_PAGES`` exceeds ``FAR_FRAMES`` or 2^29, the block refuses, sets
   ``STATUS.INIT_REFUSED`` and writes nothing. The release that builds
   compressed far pages refuses by the rule of `Configuration and
   table-init`_ instead. Table-init also empties the free-frame lists and the
   deferred-free queue (``DFQ_COUNT`` reads 0). Near frames
   ``[0, NEAR_FRAMES)`` and far frames ``[POOL_PAGES, FAR_FRAMES)`` are then
   free.
3. Program each host's pool range, extents, weight, tracker limits and
   quotas, and give quotas with the ``QUOTA`` command.
4. Set ``CTRL.ENABLE`` to allow migrations.

Start table-init only while no host traffic is in flight and no migration is
running.

Ordering
--------

These rules hold wherever two requests meet on one address or resource.

.. list-table:: Ordering rules
   :header-rows: 1

   * - Case
     - Outcome
   * - One host, one line, any mix of reads and writes
     - They take effect in the order the port accepted them. A read returns
       the data of the last earlier write of that host to the line. The line
       is the pool line, so this holds also for two HPAs that overlapping
       extents map to one pool page. After a write answered with
       ``MEM_ERROR`` the content of the line is undefined.
   * - One host, different lines
     - The order is free, and so is the order of their responses. A channel
       issues a host's requests that passed one remap bank in the order the
       bank translated them, and every line of a page passes one bank. A
       request that waits for an earlier access to its own line therefore also
       delays that host's later requests of the same bank on that channel, to
       other lines too, for up to a memory round trip.
   * - Different hosts
     - Pages are never shared between hosts, so no order is defined.
   * - Two writes of one host to one line, issued with different AXI IDs
     - Never in flight together. The block issues a write only after every
       earlier access of that host to the line on that channel has its
       response, and a read only after every earlier write. Reads after reads
       may overlap.
   * - A table read and an earlier write-back of the same table line
     - The read returns the written-back line. The block serves it from its
       write-back buffer until the write has its response.
   * - Two write-backs of one table or list line
     - Never in flight together. The newer waits for the older's response.
   * - A page copy and the owner's writes to the page
     - The copy of line L reads after every earlier write of the owner to L.
       A write that arrives while L is being copied is held and written to both
       frames after the copy. A write to a line already copied goes to both
       frames. Reads go to the source frame until the commit.
   * - The commit of a migration and requests in flight
     - Requests translated before the commit use the old frame and complete
       there. Requests translated after it use the new frame. A request
       accepted after you have read the completion of the ``PIN`` or
       ``DEMOTE`` from ``CPL`` is translated after the commit. Writes that
       reached both frames are in both.
   * - Reuse of a freed frame
     - A frame freed by a migration (the source after a commit, the destination
       after an abort) is handed out again only after every request translated
       to it has completed in memory, and after every copy access of an aborted
       migration has completed.

Migration
---------

Pages move between the tiers in 4 KiB units. One migration runs in each
migration slot of the build (see `Builds`_), at most ``HOST_SLOT_LIMIT`` of
them for one host. Software starts a migration with the ``PIN`` command (to
the other tier) or the ``DEMOTE`` command, which the policy engine turns into
a migration request.

A migration of page P from source frame S to destination frame D copies the 64
lines of S to D in the migration traffic class, while the owner keeps reading
and writing P, then switches the table entry to D. The outcome seen by the host
is the same as if no migration had happened: every read returns the last write.

A held write waits for the copy of its line. When it arrives, the copy of its
line has already been queued behind the owner's earlier requests to the page on
the source channel. The wait is bounded by the time those earlier requests take
to issue, plus two migration-class transfers paced by the share limiter (at most
``ceil(4096 / CLASS_SHARE)`` cycles each), plus a read and a write round trip.

A migration ends when it reports its outcome, and the command that started it
completes at that point. The migration keeps its slot until every host write
held for its copy has left its queue for memory (the slot drains), and each of
those writes is bounded as above. A request that finds no slot free, or whose
host holds ``HOST_SLOT_LIMIT`` slots, only because some of them still drain
waits until one has drained and then starts. It is not failed. The engine
takes one request at a time, so the requests behind it wait too, for no longer
than that drain. A request is refused, and its command completes ``FAILED``,
when its host already runs ``HOST_SLOT_LIMIT`` migrations that have not ended,
or when every slot holds a migration that has not ended. The policy engine
sends no request while as many migrations as there are slots are requested
and not ended, and a
command then completes ``BUSY`` by the checks of *Groix-MTC registers*, so the
second refusal guards the engine and no command is expected to meet it.

Each source channel has its own part of the copy buffer, with room for L
lines that it has read and not yet written (the copy buffer lines of
`Builds`_). A line's room is taken about 17 cycles before its read is issued,
so on a channel whose round trip is R cycles a room lasts about R + 17 cycles,
and the channel can keep up a copy rate of L / (R + 17) lines per cycle. In
the large and small builds this covers every ``CLASS_SHARE`` up to 2048 (one
half) at the far round trip of about 120 cycles and the near round trip of
about 40, so the copy buffer does not limit copies. Every copy of a line is
one class read on the source channel and one class write on the destination
channel, so with enough slots busy a source and destination channel pair
moves one page in every
``64 * 4096 / min(CLASS_SHARE, 2048)`` cycles (512 cycles at the default share)
when no other class traffic uses those channels, and the pairs of the two tiers' channels
work in parallel.

Each channel has class trackers reserved for copies (the copy trackers of
`Builds`_), which in the large and small builds cover the default share.
Copies above it take trackers from the shared pool of the hosts like a
host without a reservation, and only while the pool holds two trackers beyond
every host's unused ``HOST_TRACKER_MIN``. A channel whose round trip is R
cycles therefore copies at most min(s / 4096, T / R) lines per cycle, where s
is the effective share and T the copy trackers it holds: the reserved copy
trackers and up to the host trackers less every host's ``HOST_TRACKER_MIN``
and the trackers that hosts hold above it. When you reserve the whole pool
with ``HOST_TRACKER_MIN``, T is the reserved copy trackers alone. Hosts
without a reservation can still borrow one tracker each from the unused
reservations in that setting (see ``HOST_TRACKER_MIN`` in the register map),
and copies borrow none.

A migration whose destination tier has no free frame waits for one and is not
refused. A ``QUOTA`` command that sets a cap below the host's near occupancy is
accepted, and the policy engine then demotes the host down to its cap (see
*Automatic tiering*).

An AXI error on a copy aborts the migration: the page stays on S, held writes
complete on S only, and D is freed under the reuse rule above. The ``COPY``
fault is logged.

Automatic tiering
-----------------

The block promotes hot far pages and demotes cold near pages by itself. Three
units take part. The hot-page tracker counts sampled far accesses of each page
in the current epoch. The cold scanner sweeps the remap table, clears access
bits and ranks each host's near pages that stayed cold. The policy engine turns
both into migration requests within each host's cap, reservation and budget.
Every automatic migration is an ordinary migration with the outcome described
above, so the host never sees a difference in data.

Hot-page tracker
~~~~~~~~~~~~~~~~

Every host read or write that the translation stage sends to a far frame is a
far access of its pool page. The tracker samples one far access in
2^``SAMPLE_LOG2``, chosen by an LFSR. With ``SAMPLE_LOG2`` 0 every far access
is sampled. Each far channel has its own count-min sketch (rows and columns
in `Builds`_) of 16-bit saturating counters for the accesses to frames on that
channel. A sample finds the smallest of its page's counters, one in each row,
and raises by one every one of them that holds that value (a conservative
update). The page's estimate is the new smallest value, so it grows by exactly
one per sample, and a counter shared with a hotter page takes none of the
colder page's samples. With 1,024 columns, row r uses column
``p[9:0] ^ rotl10(p[19:10], r) ^ rotl10(p[28:20], 3 * r)`` of page p, where
``rotl10`` rotates a 10-bit value left and ``p[28:20]`` is taken as a 10-bit
value. Pages 0 to 1,023 therefore never share a counter, and two pages that
share a counter in one row rarely share one in another.

A sketch takes one sample per cycle. A sample that finds its sketch busy is
dropped and counted in ``SAMPLE_DROPS``. Software that needs exact counts in a
test keeps the far traffic of each far channel below one access per cycle.

Each host has a table of hot candidates (see `Builds`_), each holding a page
and its latest estimate. A sample of page p of host h with estimate e updates
the table as follows.

1. If p is in the table, its estimate becomes e.
2. Otherwise, if an entry is free, p is entered with e in the lowest-numbered
   free entry.
3. Otherwise, if e is larger than the smallest estimate in the table, p
   replaces the entry with the smallest estimate (the lowest-numbered one of
   equal estimates).
4. Otherwise the sample changes no entry.

A host's candidate table takes one sample per cycle. When samples of one host
reach it from two far channels in the same cycle, one changes the table and the
other is counted in ``SAMPLE_DROPS``. Both count in their sketch and in the
histogram. A touch reaches the candidate table seven cycles after it leaves the
translation stage, and a forget acts on the table within five cycles.

Each host also has a 16-bin histogram. Bin b counts the samples of the epoch
whose estimate became exactly 2^b. Because an estimate grows by one per sample,
bin b is close to the number of pages whose estimate reached 2^b, and the bins
never grow with b except through sketch collisions. Bins saturate at 65,535.

At an epoch advance the sketches, the candidate tables and the current
histograms start again from zero, and the histograms of the finished epoch are
kept for the policy engine and for ``HIST``. The sketch is cleared in the
background, and a counter of the finished epoch reads as zero until it is.

Cold scanner
~~~~~~~~~~~~

While ``SCAN_INTERVAL`` is not 0 and table-init has completed, the scanner
visits the table lines of the pool in order, from line 0 to line
``ceil(POOL_PAGES / 16) - 1``, and starts over. A line belongs to the host whose
pool range holds the line's first page, and a line that belongs to no host is
skipped without a visit. One visit is in flight at a time, and a visit starts at
least ``SCAN_INTERVAL`` cycles after the bank accepted the previous one. Each
full pass is a sweep.

A stop (``SCAN_INTERVAL`` written to 0) keeps the scanner's place and takes
effect within two cycles, and a visit already offered to its bank completes. A
change of ``POOL_PAGES`` or of any host's pool range, and every completed
table-init, restart the sweep at line 0. Change the pool ranges only while the
scanner is stopped.

A visit passes the line's remap bank like a migration operation. If the line is
not cached it is fetched and cached as a miss of its owner would be. At the
translation stage the visit reads the 16 entries and then clears every access
bit of the line. An entry is cold when its tier is near, its migrating bit is
clear and its access bit was clear. A line whose table read fails yields no
cold entries.

Each host has a list of cold candidates (see `Builds`_), each holding a page
and the number of sweeps in which it was found cold, up to 15. A visit of a
line of host h updates h's list as follows.

1. A listed page of the line that is not cold leaves the list.
2. A listed page that is cold has its count raised by one.
3. A cold page that is not listed enters with a count of 1 if the list has a
   free entry, and is passed over otherwise. New pages of one line enter in
   page order, each into the lowest-numbered free entry.

A visit whose table read fails therefore removes the line's listed pages. The
policy engine takes a host's candidate with the highest count (the one in the
lowest-numbered entry of equal counts), which leaves the list.

Policy engine
~~~~~~~~~~~~~

The policy engine keeps, for each host, its near occupancy O, reservation R,
cap C and a budget of automatic migrations per epoch that refills to
``CMD_BUDGET`` of its last ``QUOTA`` command at every epoch advance. Its
headroom is the smaller of C minus O minus its promotions in flight and the free
near frames that are not kept back for other hosts' unused reservations.

At every epoch advance the engine sets each host's threshold T to the smallest
bin b whose count in the finished epoch's histogram is at most the host's
headroom. If no bin qualifies, T is 16 and the host is not promoted in that
epoch. T is readable in ``HOST_THRESHOLD``.

During the epoch the engine visits the hot candidates of every host in turn, one
per cycle. With ``POLICY_CTRL.PROMOTE`` set, a candidate of page p with estimate
e qualifies when ``e * 2^EPOCH_PERIOD_LOG2 >= 2^T * max(t, 2^(EPOCH_PERIOD_LOG2 - 4))``,
where t counts the cycles since the epoch began, and p is not pinned and no
migration of p is requested or running. Each host keeps the qualifying
candidate with the highest estimate seen since its last promotion. A newer
candidate replaces it only with a higher estimate, a later visit of the same
page updates its estimate, and the kept page is dropped when a visit finds that
it no longer qualifies, when a migration of it is requested, and at every epoch
advance. The kept page is promoted when the host has budget and headroom. Hosts
with a kept page take turns at the migration request port, so the hottest page
of each host is promoted first even while copies are the bottleneck.

While another host's move to near that covers part of that host's reservation
is in flight, a promotion needs a headroom of 2. Such a move can end in the
cycle of the decision, and its end takes one frame from every other host's
headroom. A host at its cap with
``POLICY_CTRL.SWAP`` set first demotes its coldest candidate, if its occupancy
stays at or above its reservation and it has budget for both moves. Each
promotion and each swap demotion uses one unit of budget. When a promotion
ends, its page leaves the hot candidate table whatever the outcome.

A host whose occupancy, less its demotions in flight, is above its cap is
demoted one cold candidate at a time until it is at its cap. These demotions
need neither budget nor ``POLICY_CTRL`` and wait while the host has no cold
candidate, so the cold scanner must run for a cap cut to take effect. Cap
demotions and swaps never take a pinned page, so a host with more pinned near
pages than its cap stays above its cap.

The engine never demotes a host below its reservation and never demotes one
host's page to make room for another. Software commands go first, then cap
demotions, then swaps and promotions. Automatic moves skip a host that has
``HOST_SLOT_LIMIT`` migrations running. A cold page that the engine took but no
longer needs to demote is dropped, and the scanner finds it again in a later
sweep if it stays cold. Thresholds are set about 30 cycles after the epoch
advance, and promotions wait until then.

Epochs and reclamation
----------------------

The block counts time in epochs of ``2^EPOCH_PERIOD_LOG2`` cycles. Every
request is tagged at translation with the current epoch, and a ring of four
counters tracks the requests of the last four epochs until their memory
accesses complete. An epoch advances when its period has expired and the
oldest epoch of the ring has no request in flight. Otherwise the advance waits,
and host traffic does not. A freed frame is handed out again only when the
epoch in which it was freed and every older epoch have drained.

Channel sharing
---------------

Each channel issues at most one read and one write per cycle. Hosts share it
by their ``HOST_WEIGHT`` registers. Each host has a reserved minimum of the
channel's host trackers (``HOST_TRACKER_MIN``) and a maximum
(``HOST_TRACKER_MAX``) and draws the rest from a shared pool.

Table, list and copy traffic form a traffic class with priority over hosts,
limited by a share limiter per direction: in any window of 4,096 cycles, class
transfers in one direction never exceed ``CLASS_SHARE`` (default 512, one
eighth). The limiter paces issue evenly. The class issues at most one transfer
every two cycles in each direction, so a ``CLASS_SHARE`` above 2048 acts as
2048. When ``CLASS_SHARE`` is changed, a window that contains the change holds
at most as many class transfers as the larger of the old and the new share
allows. After the share is lowered, the class issues nothing while the
trailing 4,096 cycles hold as many transfers as the new share, so no transfer
closes a window that holds more transfers than the share in force when it was
issued and accepted.

Guaranteed rate
   Every point where hosts are arbitrated (the arbiter of each remap bank and
   the host arbiter of each channel, per direction) keeps a rate counter per
   host. Let q(h) be the quantum of host h, its ``HOST_WEIGHT`` or 1 where
   that is 0, W the sum of the quanta of all host ports of the build, and B
   the ``RATE_BURST`` register (default 16, and 0 acts as 1). At the bank
   arbiters a value below 2 acts as 2, so that three grants charged at once
   to a counter at W stay within its floor. In every cycle
   offered to hosts, host h's counter gains q(h). A cycle is offered unless
   it is taken by class traffic or a scanner visit that is charged to no
   host. Each grant charged to h takes W away, and the counter stays within
   -B W and +B W. A host is within its rate while its counter is at least W,
   or while its queue at that arbiter has been empty in one of the last
   ``RATE_WINDOW`` cycles (default 64). Hosts within their rate are granted
   first, by weighted deficit round robin among them. The other hosts are
   granted, by weighted deficit round robin among them, only in a cycle in
   which no host within its rate has an eligible head. The arbiter therefore
   stays work-conserving.

Charges
   A grant is charged to a host for its own requests and for the work done
   for its pages: its remap fills and replays, the migration operations on
   its pages, the table reads of its misses, and both transfers of a copy of
   one of its pages (the read on the source channel and the write on the
   destination channel). A bank operation that writes a table line (a fill,
   install, commit, abort or relock) also costs the bank a write cycle, so it
   is charged as two grants. A fill that carries the host read or write
   waiting at the head of its miss, after a table read that succeeded, is
   charged as three at its grant, and one of the three is returned when the
   fill then installs nothing, because no way of its set can take the line or
   every way is locked. A copy transfer and a table read are charged in
   the channel where they issue, in the direction of the transfer, and the
   cycle they take stays offered, so the charge takes the place of a grant of
   the host. A head that is granted and then cancelled on a hazard or for
   lack of a tracker keeps the deficit round robin turn it used, and only its
   rate charge is returned.

The class picks its next charged read by host. Each host has its own queue of
table reads, and a host's table reads and the copy reads of its pages are
ranked by the two tiers of the channel's read arbiter, with weighted deficit
round robin among the hosts of a tier. A miss of one host therefore never
waits behind another host's table reads. A copy read of a line with a held
write goes ahead of its host's table reads, but never ahead of another host.
Charged reads and list reads alternate.

A host h that always has an eligible head at a channel is granted, in each
direction, at least once in every T(h) cycles:

.. math::

   T(h) = \left\lfloor \frac{4096 \left( \left\lceil \frac{(B + 1) W}{q(h)}
   \right\rceil + \sum_{i \ne h} q(i) + 1 \right) + 4095 + s}{4096 - s} \right\rfloor

The first term is the longest time a host at the floor of its counter needs to
climb to W, the second the longest turn of the other hosts of the upper tier,
and the 1 is the cycle of the grant. s is the largest effective
``CLASS_SHARE`` in force during the interval or the 4,096 cycles before it.
The bound assumes that the memory accepts every cycle, that h waits for no
hazard, tracker or write data, that the weights, ``RATE_BURST`` and
``RATE_WINDOW`` stay unchanged, and that no grant of another host costs
nothing (a dropped destination half). It does not
cover an interval in which a table read or copy transfer is charged to h, or
one that starts while the deficit round robin still works off such a charge
(h's deficit below zero), because each such charge delays h by up to the
climb of W/q(h) offered cycles and a turn of the other hosts. Grants of
other hosts that are cancelled and refunded take no cycle from the bound,
since they use their host's turn.

A host h that has a request its bank may grant in every cycle (a new request
with its credits, or an operation of its miss buffer that is not held for room
in the write queue) is granted by the bank arbiter at least once in every
:math:`T_b(h)` cycles:

.. math::

   T_b(h) = \left\lfloor \frac{4}{3} \left( \left\lceil \frac{(B_b + 1) W}{q(h)}
   \right\rceil + 2 \sum_{i \ne h} q(i) + 8 \right) \right\rfloor

:math:`B_b` is ``RATE_BURST`` as the bank uses it, at least 2. The first term
is the climb of h's counter, in offered cycles, as at the channels. The second
is one turn of each other host, in which every grant can be followed by the
write bubble of the line it queues. The 8 covers the lines that are queued or
in the bank pipeline when the interval starts, the cycles a charge takes to
reach the counter, and the cycle of the grant. Scanner visits are the only
cycles not offered. A visit or a migration operation takes at most one cycle in
four while a host waits, which the factor 4/3 covers, so the bound holds for
every ``SCAN_INTERVAL``. The bound assumes that the weights, ``RATE_BURST``
and ``RATE_WINDOW`` stay unchanged. It does not cover an interval in which a
migration operation or relock of h's pages is charged to h, or that starts
within three cycles of such a charge, nor one in which a relock is granted,
because relocks go ahead of every host.

Latency
-------

Each figure counts clock edges from the edge at which the first event is
sampled (``host_req_valid`` accepted, or ``r_valid`` high) to the edge at which
the second is first sampled high.

.. list-table:: Latency at an idle block
   :header-rows: 1

   * - Path
     - Cycles
   * - Host request to AR or AW valid, remap cache hit
     - at most 12
   * - R beat to host response valid, response credit held
     - at most 4

Faults and interrupts
---------------------

Every fault is logged in the fault log with its code, host, tag and a
code-specific info field (see *Groix-MTC registers*). Faults that are lost on
the way to the log, or find it full, are counted in its overflow count
(``FAULT_LOST``).

.. list-table:: Fault codes
   :header-rows: 1

   * - Code
     - Name
     - Logged when
     - Info
   * - 0
     - ``FIREWALL``
     - A request matches no extent or leaves its pool range
     - HPA[49:6], the low 44 bits of the line address
   * - 1
     - ``TAG_BUSY``
     - A request reuses an outstanding tag
     - HPA[49:6], the low 44 bits of the line address
   * - 2
     - ``NO_CREDIT``
     - A request is presented without a credit
     - HPA[49:6], the low 44 bits of the line address
   * - 3
     - ``FLUSHING``
     - A request is presented during flush
     - HPA[49:6], the low 44 bits of the line address
   * - 4
     - ``HOST_MEM``
     - A host access gets an AXI error
     - AXI address
   * - 5
     - ``TABLE_READ``
     - A table read gets an AXI error, or a miss finds every way of its set
       locked
     - AXI address
   * - 6
     - ``TABLE_WRITE``
     - A table write-back or a table-init write gets an AXI error
     - AXI address
   * - 7
     - ``COPY``
     - A migration is aborted by copy errors, once per migration
     - Pool page
   * - 8
     - ``LIST``
     - A free-list or deferred-free line gets an AXI error
     - AXI address
   * - 9
     - ``CREDIT_STALL``
     - A response waits for a credit past ``CREDIT_TIMEOUT``
     - Tag
   * - 10
     - ``TABLE_INIT``
     - Table-init is refused
     - ``POOL_PAGES``

The interrupt is the OR of the unmasked causes of ``INT_STATUS``.

Registers and commands
----------------------

The register map, the command and completion formats and the fault-log format
are in *Groix-MTC registers*.

Compressed far pages
--------------------

The RTL of this release does not implement compressed far pages yet, and until
it does their registers are unmapped, so an access to one gets ``pslverr``, a
write to it is ignored and a read of it returns 0.

Most pages that the block demotes are cold, and most cold pages hold zeros,
small integers or pointers into a narrow range. With compression, a demoted
page whose 64 lines each fit in 32 bytes is stored in a 2 KiB compressed
frame, so the far tier can back more pool pages than it has 4 KiB frames. The
ratio is fixed at 2:1. The place of every line therefore follows from the
remap entry, and a line is still read or written with one single-beat AXI
transfer. You give the compressed region with ``COMP_BASE``, ``COMP_FRAMES``
and ``COMP_STACK_BASE`` and enable compression for each host with
``HOST_COMP_CTRL.ENABLE`` (see *Groix-MTC registers*). With ``COMP_FRAMES`` at
0 no page is ever compressed.

The migration rules below were checked with the compressed runs of the
migration model before any RTL was written. The model has one host, so the
far reservation rule among several hosts and the order of several claims are
outside it. The decisions listed in the guide *Protocol models* (section
*Decisions*) are part of these rules, and each of them appears below.

Compressed frames
~~~~~~~~~~~~~~~~~

Compressed frame c lies on far channel ``c mod NF`` at address
``COMP_BASE * 4096 + (c >> log2 NF) * 2048``. Line L of the page that it holds
takes a 32-byte slot, bytes ``[32 (L mod 2), 32 (L mod 2) + 32)`` of the
64-byte beat at the frame's address plus ``(L >> 1) * 64``. Lines 2k and 2k + 1
thus share one beat, with the even line in its lower half.

A read of line L is a single-beat read of its beat, and the block takes the
half of line L from the data. Only a copy writes a compressed frame. It writes
line L as a single-beat write of the beat with the 32 strobes of its half set
and the other 32 clear. The other AXI fields are as in `Memory channels`_.

Each far channel holds ``ceil(COMP_FRAMES / NF)`` compressed frames from
``COMP_BASE * 4096``. You must keep this region apart from the far frames
(``ceil(FAR_FRAMES / NF)`` pages from ``FAR_BASE`` on every far channel) and
below 2^44.

Line codes
~~~~~~~~~~

A slot holds a 4-bit code in its bits 255:252 and a payload in bits 251:0. Slot
bit k is bit ``256 (L mod 2) + k`` of the beat, so slot byte i is beat byte
``32 (L mod 2) + i``, and byte i of a beat lies in bits ``[8i+7:8i]`` as on the
AXI data bus and in host data. The code is therefore the upper half of slot
byte 31. A field of several bytes is little-endian, with its lowest byte at the
lowest address. For the codes, a line is taken as eight 64-bit words, word i in
line bits ``[64i+63:64i]``, or as sixteen 32-bit words, word i in bits
``[32i+31:32i]``.

.. list-table:: Line codes
   :header-rows: 1
   :widths: 8 18 34 40

   * - Code
     - Name
     - Decoded line
     - Payload fields (slot bits)
   * - 0
     - ``ZERO``
     - Every byte 0
     - None
   * - 1
     - ``REPEAT``
     - Every 64-bit word is V
     - V in 63:0
   * - 2
     - ``BASE8_DELTA1``
     - 64-bit word i, for i from 0 to 7, is (M[i] ? 0 : B) + sext(D[i])
     - B in 63:0, D[i] in ``[64+8i+7:64+8i]`` (127:64), M in 135:128
   * - 3
     - ``BASE4_DELTA1``
     - 32-bit word i, for i from 0 to 15, is (M[i] ? 0 : B) + sext(D[i])
     - B in 31:0, D[i] in ``[32+8i+7:32+8i]`` (159:32), M in 175:160
   * - 4
     - ``BASE8_DELTA2``
     - 64-bit word i, for i from 0 to 7, is (M[i] ? 0 : B) + sext(D[i])
     - B in 63:0, D[i] in ``[64+16i+15:64+16i]`` (191:64), M in 199:192
   * - 5 to 15
     - Unused
     - Every byte 0
     - None

sext(D) extends a delta to the width of the word by its top bit, and the add
wraps at the width of the word. Mask bit M[i] (bit i of M) selects the implicit
zero base for word i instead of the explicit base B. The compressor writes 0 to
every payload bit that no field of the code names, and the decompressor ignores
those bits. Every slot therefore decodes to a defined line, also one that has
not been written since power-up, and an unused code reads as a zero line.

The compressor stores a line with the lowest-numbered code that fits it:

* ``ZERO`` fits a line whose every byte is 0.
* ``REPEAT`` fits a line whose eight 64-bit words are equal.
* A base-delta code with words of w bits and deltas of d bits fits as follows.
  A word fits the zero base when it equals the sign extension of its own low d
  bits. B is the first word, in word order, that does not fit the zero base,
  or 0 when every word fits it. The code fits when every word that does not fit
  the zero base, less B modulo 2^w, equals the sign extension of its low d
  bits. A word that fits the zero base is stored with M[i] set and D[i] its low
  d bits. Any other word is stored with M[i] clear and D[i] the low d bits of
  the word less B.

A line that no code fits cannot be stored in a compressed frame. The reference
model must build the same slot bit for bit, because software and the
testbench see memory. For example, a line whose 64-bit word i is
``0x0000_7F00_1234_5000 + 8i`` is stored with code 2. Its slot bytes 0 to 7
are ``00 50 34 12 00 7F 00 00`` (B), bytes 8 to 15 are
``00 08 10 18 20 28 30 38`` (the deltas), bytes 16 to 30 are 0 (M clear and
unused bits), and byte 31 is ``0x20``.

Remap entries of compressed pages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A far entry with bit 30 set is compressed, and its ``frame`` field numbers a
compressed frame. Bit 30 keeps its meaning as the accessed bit in near
entries.

.. list-table:: Bit 30 of a remap entry
   :header-rows: 1
   :widths: 12 18 70

   * - Tier
     - Bit 30
     - Meaning
   * - Near
     - ``accessed``
     - Set when a request translates to the page. The cold scanner tests and
       clears it.
   * - Far
     - ``compressed``
     - Set when ``frame`` is a compressed frame. Only a commit and table-init
       write it.

The translation stage sets bit 30 only in near entries. A scanner visit tests
and clears it only in near entries, leaves bit 30 of every far entry of its
line unchanged and never finds a far entry cold. Every commit writes bit 30
together with the new frame: set for a compressed destination and clear for
any other. The accessed bits are written by mask, so without this rule a near
page read during a plain demotion would keep its accessed bit after the commit
and be taken for a compressed page. An abort changes only the migrating bit,
so a compressed source stays compressed and a near source keeps its accessed
bit.

Frame lists
~~~~~~~~~~~

Free compressed frames come from a third free stack, built like the near and
far stacks. Its top entries are kept on chip, and whole lines of 16 entries
spill to and fill from its region in near memory in the table class. The
region starts at ``COMP_STACK_BASE``, is laid out like the table (line i on
near channel ``i mod NN`` at ``COMP_STACK_BASE * 4096 + (i >> log2 NN) * 64``),
holds a frame number in bits [28:0] of each 32-bit entry and needs
``ceil(COMP_FRAMES / 16)`` lines. Compressed frames that were never used come
from a bump pointer of their own, so the region needs no initialization. An
AXI error on one of its lines is handled like an error on any other list line.

A deferred-free entry also names the kind of its frame. In the release that
builds compressed far pages the entry is 64 bits wide, eight to a line, entry k
in bits [64k+63:64k] of the line. This layout holds whether or not you
configure compression, and it replaces the 32-bit entry of `Memory channels`_,
which the RTL of this release uses.

.. list-table:: Deferred-free entry with compressed far pages
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 28:0
     - ``frame``
     - Frame number within its kind
   * - 29
     - ``tier``
     - 0 near, 1 far
   * - 30
     - ``compressed``
     - Set for a compressed frame, whose ``tier`` is 1
   * - 31
     - Reserved
     - 0
   * - 33:32
     - ``epoch``
     - Epoch in which the frame was freed
   * - 63:34
     - Reserved
     - 0

The deferred-free region then needs
``ceil((NEAR_FRAMES + FAR_FRAMES + COMP_FRAMES) / 8)`` lines. Keep the
compressed stack region apart from the table and the other list regions, as
they are kept apart from each other.

Configuration and table-init
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With compression the `Configuration sequence`_ changes in two steps. In step 1
you also program ``COMP_BASE``, ``COMP_FRAMES``, ``COMP_STACK_BASE`` and the
pool range of every host, because table-init loads each host's far and
compressed counts from the pool ranges. In step 3 you also program
``HOST_FAR_RESERVE`` and ``HOST_COMP_CTRL`` of every host. The sum of the far
reservations must not exceed ``FAR_FRAMES``. The block does not check this sum,
and with a larger one the guarantee of `Far reservations`_ does not hold.

Table-init is refused, as described under `Configuration sequence`_, when
``POOL_PAGES`` exceeds 2^29, when ``COMP_FRAMES`` exceeds 2^29, or when
``POOL_PAGES`` exceeds both ``FAR_FRAMES`` and ``COMP_FRAMES``. The
``TABLE_INIT`` fault then holds ``POOL_PAGES`` in info bits 29:0, as before,
and sets info bit 32 when ``COMP_FRAMES`` exceeds 2^29. Otherwise table-init
writes the table and empties the lists as follows.

.. list-table:: Table-init with compressed far pages
   :header-rows: 1
   :widths: 22 34 44

   * - Pool
     - Entry p
     - Free after table-init
   * - ``POOL_PAGES <= FAR_FRAMES``
     - Far frame p, bit 30 clear, as without compression
     - Near ``[0, NEAR_FRAMES)``, far ``[POOL_PAGES, FAR_FRAMES)``, compressed
       ``[0, COMP_FRAMES)``
   * - ``POOL_PAGES > FAR_FRAMES``
     - Far tier, compressed frame p, bit 30 set
     - Near ``[0, NEAR_FRAMES)``, far ``[0, FAR_FRAMES)``, compressed
       ``[POOL_PAGES, COMP_FRAMES)``

In the second case every far frame is free, so the far reservations hold from
the start. The data of a compressed page before its first write is whatever
its slots decode to, as an uncompressed frame holds whatever memory holds.
Table-init sets ``HOST_NEAR_OCCUPANCY`` to 0 and loads ``HOST_FAR_OCCUPANCY``
or ``HOST_COMP_OCCUPANCY``, whichever matches the frames that it gave, with the
number of pages of the host's pool range below ``POOL_PAGES``. The other of
the two is set to 0. Only table-init loads these counts from the pool ranges,
and every commit then counts for the page's owner of that time. If
``COMP_FRAMES`` or any ``HOST_FAR_RESERVE`` is not 0, you must therefore run
table-init after every change of a pool range, before the hosts' traffic
starts again. The block does not check this, and without it the counts of the
hosts involved are undefined.

Demotion into a compressed frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A demotion of a near page whose owner has ``HOST_COMP_CTRL.ENABLE`` set takes a
compressed frame when one is free, and is then a compressing demotion. This
holds for the policy engine's demotions and for ``DEMOTE`` alike. A demotion
that finds no free compressed frame is a plain demotion from the start, and
it is requested only when the rule of `Far reservations`_ gives it a far
frame. A ``PIN`` to far is always a plain demotion, because a pinned page is
never compressed.

Every line that a compressing demotion reads from the source passes the
compressor on its way to the compressed frame. Host writes are not mirrored,
because a host write can carry partial strobes and the compressor needs the
whole line. Reads and writes go to the source, and a write returns its line to
NOT_COPIED, so that every line is copied after its last write:

* A write to a COPIED line returns the line to NOT_COPIED when it is
  translated.
* A write to a line in COPYING marks a return, which the line's copy takes
  when it ends, in place of COPIED. Several writes to one line in COPYING make
  one return.
* A read of a line in COPYING goes to the source at once and is not ordered
  behind the line's copy token. Only the copy read waits for earlier writes of
  the line, as in every migration.

The attempt ends when a line fits no code, or when the count of returns in the
attempt reaches 64, since such a page is not cold. The slot then restarts as a
plain demotion:

1. The slot's attempt number advances at once. The number is one bit, 0 for
   the compressing attempt and 1 after the restart, since a slot restarts at
   most once. Every copy token and every copy completion carries it.
2. Tokens of the ended attempt are dropped at the translation stage and at the
   head of their sub-queue. Copy reads of the ended attempt discard their data
   when it returns, and its copy writes in flight complete into the compressed
   frame.
3. Once no token of the ended attempt is queued and none of its copies is in
   flight, the compressed frame enters the deferred-free queue with the current
   epoch. The slot takes a far frame under the rule of `Far reservations`_, or
   claims a coming one and waits for its epoch. When the rule gives the owner
   no far frame, free or coming, the slot aborts, the page stays near and a
   ``DEMOTE`` completes ``FAILED``. Otherwise the slot sets every line to
   NOT_COPIED and copies the page again from line 0 as a plain demotion. The
   migration model checks the claim in its safety run and the abort only in
   its progress run, which has no data values.

A token of the ended attempt that is still in the bank pipeline at the restart
is dropped later at the translation stage by its attempt number. Host writes
between the end of the attempt and the restart go to the source and change no
line state. A copy error of an ended attempt is discarded with its data and
does not abort the slot, and it logs a ``COPY`` fault. A copy error of a
running compressing attempt aborts the slot as in a plain migration, the page
stays near and the compressed frame enters the deferred-free queue. When a
copy error and the end of the attempt reach the engine in the same cycle, the
end of the attempt is taken first, so the error is one of the ended attempt
and the slot restarts. The restart copies every line again, so nothing that
the failed copy wrote is kept.

The engine sends the commit operation once every line is COPIED, and it has at
most one commit operation in flight. At the translation stage, in the cycle in
which it applies, the commit checks again that every line is COPIED with no
return pending. If a line has returned since the commit was sent, the commit is
cancelled, and the engine sends it again once every line is COPIED. A restart
and an abort both wait for the outcome of a commit operation in flight. The
commit maps the page to the compressed frame with bit 30 set. From then on
reads of the page go to the compressed frame, and a write starts an expansion.

Migration out of a compressed frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A promotion of a compressed page, by the policy engine or by a ``PIN`` to near,
and an expansion (see `Expansion on a write`_) copy out of a compressed frame.
Their copy reads pass the decompressor. A compressed frame never takes a host
write, so the destination serves each line once its copy has begun:

* An engine copy token whose line is not NOT_COPIED at the translation stage is
  dropped there and reported done, so no line is ever copied twice.
* A read of a NOT_COPIED line goes to the source.
* A write to a NOT_COPIED line starts the line's copy. The translation stage
  issues the copy token itself with the write's second entry credit, the line
  becomes COPYING, and the write is held at the destination. In an expansion
  to far both go to the owner's far sub-queue, the token first. The token that
  a write issues is kept apart from the engine's own token for the line, so the
  engine's token can still be in the bank while the write's copy is in flight.
* A request to a line in COPYING goes to the destination and is held until the
  line is COPIED. A request to a COPIED line goes to the destination without a
  hold.

A copy error aborts the slot only while no host request has been translated to
the destination, held or not. The choice between abort and retry is made in one
step with the translation of requests, so no request is translated to the
destination in the cycle in which a copy error aborts the slot. After an abort
the page stays in its compressed frame, reads of it go to the source (also for
lines that were copied), and writes wait in the bank until a new migration of
the page is installed. Such a write parks and asks for an expansion like any
write to a compressed page.

Once a request has been translated to the destination, a copy error retries the
line's copy once instead. The retry issues the copy read again without a token,
because a token would be dropped while the line is in COPYING. A line has one
retry, counted over its copy read and copy write errors together, and requests
to the line, also writes that arrive after the first error, stay held through
the retry. If the retry fails too, the line is lost:

* Every request held for the line, and every request translated to the line
  later while it is in COPYING, is answered with ``MEM_ERROR`` without a memory
  access.
* The engine writes a zero line to the destination line (a class write with
  every strobe), and writes it again after every error until it gets an OKAY
  response. The destination frame can still hold another host's data, so the
  line must never be served before the zero line is in it.
* The line becomes COPIED only with that OKAY response. A request translated
  after it is served at the destination and issues after the zero line has
  completed, so a read then returns zeros.
* A ``LINE_LOST`` fault is logged and the ``FATAL`` interrupt cause is raised
  (see `Other units`_).

The page commits once every line is COPIED, so no request ever waits on a line
that will not be copied. A zero line that memory never accepts keeps its slot,
and requests to its line keep getting ``MEM_ERROR``. Every copy error also logs
a ``COPY`` fault, except that only the first error of a line's zero line write
logs one.

The engine's operations reach the translation stage in order, so the commit
passes it after every token that the engine sent before the commit. A dropped
token therefore never names a slot that has committed.

Expansion on a write
~~~~~~~~~~~~~~~~~~~~

A write to a compressed page that is not migrating cannot go to its frame. It
parks in its remap bank like a miss that waits for an MSHR, and every later
request of that host that passes the same bank waits behind it, in order. The
bank asks the policy engine, the only unit that requests migrations, to expand
the page. The engine chooses the destination when it takes the request, before
the expansion waits for a slot, as follows:

1. To near, when the owner has the headroom that a promotion needs (see
   `Policy engine`_).
2. Otherwise to a far frame, when the rule of `Far reservations`_ gives the
   owner one, free or coming. A coming frame makes the expansion wait for the
   epoch that releases it.
3. Otherwise, when the owner is below its near reservation (O + N < R, as in
   the command checks of *Groix-MTC registers*) and a near frame can still
   come for it, the expansion waits, and the engine tries steps 1 and 2 again
   whenever a migration ends or an epoch releases frames. A near frame can
   come while another host's move to near is in flight, while a demotion of a
   near page is in flight, or while near frames wait in the deferred-free
   queue.
4. Otherwise the write is answered with ``MEM_ERROR`` and does not change
   memory, a ``CAPACITY`` fault is logged, the page stays compressed and the
   requests parked behind the write replay.

The expansion counts in N or F of its owner from that choice on, and its
frame, or its claim on a coming one, is its own from then. It then waits for a
free migration slot, within ``HOST_SLOT_LIMIT`` of its owner. This wait ends,
because every migration that holds a slot has its frame or waits only for an
epoch to release one. A write that no frame can reach is therefore answered at
once, also while every slot is busy.

When the install of the expansion passes the bank, the parked write replays
and follows the compressed-source rules above, so it starts its line's copy. A
write that finds a migration of its page already requested waits for that
migration's install and asks for no second one. If that migration ends without
an install, because it is refused or because ``STATUS.FATAL`` keeps it from
starting, the write asks for an expansion at that point, as if it had just
parked. An expansion needs neither
``CTRL.ENABLE`` nor ``POLICY_CTRL``, and it uses no migration budget. The
engine takes expansions after software commands and ahead of every automatic
move (cap demotions, swaps and promotions). While ``STATUS.FATAL`` is set no
expansion is requested, and the write is answered as in step 4.

A ``PIN`` to far of a compressed page expands it into a far frame, since a
pinned page is never compressed, and completes ``FAILED`` when the rule of
`Far reservations`_ gives the owner no far frame. A ``DEMOTE`` of a compressed
page completes ``DONE`` without a migration, as for any far page. Like every
``DEMOTE`` that would be a plain demotion, it completes ``FAILED`` instead when
that rule gives the owner no far frame, because the block learns the page's
tier only from the migration.

Far reservations
~~~~~~~~~~~~~~~~

With compression the pool can exceed the far frames, so far frames can run
out. Each host therefore has a far reservation (``HOST_FAR_RESERVE``), kept
like the near one. For host h let F(h) be ``HOST_FAR_OCCUPANCY`` plus the
migrations of h's pages to a far frame that are requested and not yet ended,
and let U(g) be the part of ``HOST_FAR_RESERVE`` of host g not covered by F(g),
or 0. Far frames in the deferred-free queue that no migration has claimed are
coming frames. A plain demotion, an expansion to far and a restart of host h
get a far frame while F(h) is below h's far reservation, or while
``FREE_FAR`` plus the coming frames exceeds the sum of U(g) over every other
host g.

A migration that the rule allows takes a free far frame at once. When none is
free, it claims one coming frame and waits for the epoch that releases it. The
deferred-free queue hands its far frames to the claims in the order in which
they were made, and a frame handed to a claim never counts in ``FREE_FAR``.
One coming frame therefore never serves two migrations, and the test of every
other host counts only the frames that are still unclaimed.

The rule is applied when a plain demotion or an expansion is requested,
before it takes or waits for a slot, and when a restart begins. No slot is
therefore held by a migration that waits for a far frame that may never come.
When the rule gives h no far frame, free or coming:

* A plain demotion is not requested. A ``DEMOTE`` or a ``PIN`` to far completes
  ``FAILED``, also for a page that is already far, and the policy engine holds
  a cap demotion or a swap back, without a slot, and tries it again later.
* A restart aborts its slot, and the page stays near.
* An expansion goes on to step 3 of `Expansion on a write`_.

In the release that builds compressed far pages this replaces, for far
frames, the rule of `Migration`_ that a migration waits for a free frame of
its tier and is not refused. No migration takes a far frame that another
host's reservation holds, and only an expansion fails, with ``CAPACITY``.
Compressed frames have no reservation, and a compressing demotion takes any
free one. The migration model holds one host and no reservation, so it does
not check this rule.

A host whose pool pages fit within its near and far reservations together
never sees a ``CAPACITY`` error, whatever the other hosts do, as long as three
conditions hold, none of which the block checks:

* The far reservations sum to at most ``FAR_FRAMES``.
* ``STATUS.FATAL`` is clear. A table write-back error or a list line error
  sets it and stops every expansion until reset.
* Every near reservation that you raise is covered by free near frames or by
  cap cuts of other hosts, and a host whose cap you cut below its near
  occupancy keeps a far reservation of at least its pool pages less its new
  cap until its occupancy has come down to the cap.

Without the last condition the cap demotions of that host can wait without
bound, although they hold no slot, and the near frames that they would free
never reach the host whose reservation you raised. That host then gets
``CAPACITY`` errors for its pages beyond its far reservation.

The block counts each host's far frames and compressed frames at every commit,
beside its near occupancy, in ``HOST_FAR_OCCUPANCY`` and
``HOST_COMP_OCCUPANCY``.

Requests during compressed migrations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two tables below replace the table of a plain migration for the two kinds
of compressed migration. The state is the line's state when the request is
translated.

.. list-table:: Line states, compressed source (promotion or expansion)
   :header-rows: 1
   :widths: 20 40 40

   * - Line state
     - Read goes to
     - Write goes to
   * - NOT_COPIED
     - Source, through the decompressor
     - Destination, held. The write first starts the line's copy, and the line
       becomes COPYING
   * - COPYING
     - Destination, held until COPIED
     - Destination, held until COPIED
   * - COPIED
     - Destination
     - Destination
   * - After commit
     - Destination
     - Destination

.. list-table:: Line states, compressed destination (compressing demotion)
   :header-rows: 1
   :widths: 20 40 40

   * - Line state
     - Read goes to
     - Write goes to
   * - NOT_COPIED
     - Source
     - Source
   * - COPYING
     - Source, at once
     - Source, and the line returns to NOT_COPIED when its copy ends
   * - COPIED
     - Source
     - Source, and the line returns to NOT_COPIED
   * - After commit
     - Compressed frame, through the decompressor
     - Parks and starts an expansion

These rules hold wherever requests and migration operations meet on one page
or line of a compressed migration. `Ordering`_ holds for everything else.

.. list-table:: Meetings during compressed migrations
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Engine token and a write to the same NOT_COPIED line of a compressed
       source
     - Whichever reaches the translation stage first starts the copy. The
       other, if it is the engine's token, is dropped and reported done. The
       write is held at the destination until the line is COPIED.
   * - Commit of a compressing demotion and a write to a COPIED line
     - A write translated before the commit returns the line, and the commit
       is cancelled at the translation stage and sent again once the line is
       copied again. A write translated after the commit parks and starts an
       expansion.
   * - End of a compressing attempt and its tokens and copies
     - Nothing of the ended attempt marks a line COPIED or writes a frame that
       has been freed. Its tokens are dropped by attempt number, its read data
       is discarded, and the restart waits for its copy writes.
   * - Copy error and end of a compressing attempt in the same cycle
     - The end of the attempt is taken first. The error is discarded as one
       of the ended attempt and logged as ``COPY``, and the slot restarts.
   * - Copy error of a compressed source and requests at the destination
     - Abort while no request has reached the destination. After that one
       retry, then error responses for every request to the line until a zero
       line written again after each error has its OKAY response,
       ``LINE_LOST`` and a commit.
   * - Abort of a compressed source and later writes
     - The writes wait in the bank and park for a new expansion of the page.
       Reads go to the compressed frame.
   * - Several writes to one compressed page that is not migrating
     - The first parks and asks for the expansion. Every later request of
       the owner in that bank waits behind it, and they replay in arrival
       order after the install.
   * - Expansion that finds no frame
     - The write gets ``MEM_ERROR`` and a ``CAPACITY`` fault at once, also
       while every slot is busy. The requests behind it replay, and each
       further write to the page asks again.
   * - Write waiting for a requested migration of its page that ends without
       an install
     - The write asks for an expansion when the migration is refused or kept
       from starting, as if it had just parked.
   * - Reuse of a compressed frame
     - A compressed frame freed by a commit (the source of a promotion or
       expansion) or by a restart or abort (the destination of a compressing
       demotion) is handed out again under the reuse rule of `Ordering`_.

Other units
~~~~~~~~~~~

The hot-page tracker samples a request translated to a compressed frame as a
far access of its page, counted in the sketch of the compressed frame's far
channel, and a hot compressed page is promoted like any other far page. The
cold scanner is unchanged apart from the rule for bit 30.

One compressor per far channel sits on the copy path between the copy buffer
and the far write, and one decompressor per far channel sits on its read path
ahead of the tracker buffer and the copy buffer. Both take one line per cycle.
The latencies of `Latency`_ hold for compressed pages too, so a host read of a
compressed page takes at most 4 cycles from its R beat to the host response.

.. list-table:: Fault codes of compressed far pages
   :header-rows: 1

   * - Code
     - Name
     - Logged when
     - Info
   * - 11
     - ``CAPACITY``
     - A write to a compressed page finds no frame for its expansion, or
       ``STATUS.FATAL`` is set. Host and tag are those of the write.
     - HPA[49:6], the low 44 bits of the line address
   * - 12
     - ``LINE_LOST``
     - The retried copy of a line of a compressed source fails. Host is the
       page's owner, tag 0.
     - Pool line, the pool page in bits 34:6 and the line in bits 5:0

A ``LINE_LOST`` fault raises the ``FATAL`` interrupt cause, because a line of
the page has been replaced by zeros, but it leaves ``STATUS.FATAL`` clear. The
lost line leaves no table or list state wrong, so migrations and expansions of
every host go on.
