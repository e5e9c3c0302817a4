Groix-MTC registers
===================

You configure and watch the block through its APB4 completer. It decodes a
16-bit byte address and holds 32-bit registers on word-aligned addresses
(``paddr[1:0]`` and ``pprot`` are ignored). The C header ``sw/gx_regs.h``
gives every offset below, and a shift and an in-place mask for every field,
under the same names with the prefix ``GX_``.

Access rules
------------

Every transfer completes without wait states, with ``pready`` high in the
access phase. ``pready`` is low while ``rst_n`` is low and in the first cycle
after it rises, so no transfer completes then. An access phase that is on the
bus when ``rst_n`` rises completes in the second cycle after reset, the first
being its wait state. A setup phase in the first cycle after reset is seen,
and its access phase completes without a wait state.

.. list-table:: Access types
   :header-rows: 1
   :widths: 10 60

   * - Type
     - Behavior
   * - RW
     - Read and write. Byte lanes whose ``pstrb`` bit is 0 keep their value.
   * - RO
     - Read only. A write is ignored and gets no error.
   * - W1C
     - Reads the current value. Writing 1 to a bit clears it, writing 0 has no
       effect, and byte lanes whose ``pstrb`` bit is 0 clear nothing. A bit
       whose cause is present in the same cycle stays set.
   * - WO
     - Write only, reads 0. A write acts on the byte lanes whose ``pstrb`` bit
       is set, and the other lanes are taken as 0.
   * - RC
     - Read with a side effect: a read pops the queue behind the register, or
       clears the count that it returns. A write is ignored and gets no error.

An access to an address that holds no register gets ``pslverr``. A write there
is ignored and a read returns 0. The per-host registers exist only for hosts
below the build's host count (``BUILD.HOSTS``), and the extent registers only
for the build's extents (see *Builds* in the interface specification), so the
rest of those ranges is unmapped. Reserved bits read 0 and ignore writes.

A read returns the register as it was at the end of the setup phase. A write
takes effect at the end of the access phase, so a read in the next transfer
sees it.

Register map
------------

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``BUILD``
     - RO
     - build
     - Host and channel counts of the build
   * - 0x0004
     - ``CTRL``
     - RW
     - 0x0000_0000
     - Migration enable, table-init start
   * - 0x0008
     - ``STATUS``
     - RO
     - 0x0000_0000
     - Table-init and fatal status
   * - 0x000C
     - ``INT_STATUS``
     - W1C
     - 0x0000_0000
     - Interrupt causes
   * - 0x0010
     - ``INT_MASK``
     - RW
     - 0x0000_0000
     - Interrupt enables
   * - 0x0014
     - ``EPOCH``
     - RO
     - 0x0000_0000
     - Current epoch
   * - 0x0018
     - ``FREE_NEAR``
     - RO
     - 0x0000_0000
     - Free near-tier frames
   * - 0x001C
     - ``FREE_FAR``
     - RO
     - 0x0000_0000
     - Free far-tier frames
   * - 0x0020
     - ``DFQ_COUNT``
     - RO
     - 0x0000_0000
     - Frames waiting in the deferred-free queue
   * - 0x0040
     - ``TABLE_BASE``
     - RW
     - 0x0000_0000
     - Remap table base page in near memory
   * - 0x0044
     - ``NEAR_BASE``
     - RW
     - 0x0000_0000
     - Near-tier frame base page
   * - 0x0048
     - ``FAR_BASE``
     - RW
     - 0x0000_0000
     - Far-tier frame base page
   * - 0x004C
     - ``NEAR_STACK_BASE``
     - RW
     - 0x0000_0000
     - Near free-stack region base page
   * - 0x0050
     - ``FAR_STACK_BASE``
     - RW
     - 0x0000_0000
     - Far free-stack region base page
   * - 0x0054
     - ``DFQ_BASE``
     - RW
     - 0x0000_0000
     - Deferred-free region base page
   * - 0x0058
     - ``POOL_PAGES``
     - RW
     - 0x0000_0000
     - Pool pages covered by the remap table
   * - 0x005C
     - ``NEAR_FRAMES``
     - RW
     - 0x0000_0000
     - Near-tier frame count
   * - 0x0060
     - ``FAR_FRAMES``
     - RW
     - 0x0000_0000
     - Far-tier frame count
   * - 0x0064
     - ``CLASS_SHARE``
     - RW
     - 0x0000_0200
     - Migration-class share of each channel
   * - 0x0068
     - ``EPOCH_PERIOD_LOG2``
     - RW
     - 0x0000_0016
     - Epoch period
   * - 0x006C
     - ``CREDIT_TIMEOUT``
     - RW
     - 0x0000_0000
     - Response credit stall limit
   * - 0x0070
     - ``SCAN_INTERVAL``
     - RW
     - 0x0000_0000
     - Cold scanner pace
   * - 0x0074
     - ``SAMPLE_LOG2``
     - RW
     - 0x0000_0000
     - Hot-page sampling rate
   * - 0x0078
     - ``POLICY_CTRL``
     - RW
     - 0x0000_0000
     - Automatic promotion and swaps
   * - 0x007C
     - ``RATE_BURST``
     - RW
     - 0x0000_0010
     - Depth of the host rate counters
   * - 0x0080
     - ``CMD_PAGE``
     - RW
     - 0x0000_0000
     - Command argument: pool page
   * - 0x0084
     - ``CMD_TARGET``
     - RW
     - 0x0000_0000
     - Command arguments: host, tier
   * - 0x0088
     - ``CMD_RESERVE``
     - RW
     - 0x0000_0000
     - Command argument: near reservation
   * - 0x008C
     - ``CMD_CAP``
     - RW
     - 0x0000_0000
     - Command argument: near cap
   * - 0x0090
     - ``CMD_BUDGET``
     - RW
     - 0x0000_0000
     - Command argument: migration budget
   * - 0x0094
     - ``CMD``
     - WO
     - 0x0000_0000
     - Pushes a command
   * - 0x0098
     - ``QUEUE_STATUS``
     - RO, W1C
     - 0x0000_0008
     - Queue levels and the command overflow flag
   * - 0x009C
     - ``CPL``
     - RC
     - 0x0000_0000
     - Pops a command completion
   * - 0x00A0
     - ``FAULT``
     - RO
     - 0x0000_0000
     - Fault log head: code, host, tag
   * - 0x00A4
     - ``FAULT_INFO_LO``
     - RO
     - 0x0000_0000
     - Fault log head: info bits 31:0
   * - 0x00A8
     - ``FAULT_INFO_HI``
     - RC
     - 0x0000_0000
     - Fault log head: info bits 43:32, pops the entry
   * - 0x00AC
     - ``FAULT_LOST``
     - RC
     - 0x0000_0000
     - Faults lost since the last read
   * - 0x00B0
     - ``SAMPLE_DROPS``
     - RC
     - 0x0000_0000
     - Hot-page samples dropped since the last read, saturating
   * - 0x00B8
     - ``RATE_WINDOW``
     - RW
     - 0x0000_0040
     - Hold time of a host's rate after its queue empties

.. list-table:: Per-host status registers, host h at 0x0200 + 0x10 * h
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - +0x0
     - ``HOST_NEAR_OCCUPANCY``
     - RO
     - 0x0000_0000
     - Near frames the host holds
   * - +0x4
     - ``HOST_RESERVATION``
     - RO
     - 0x0000_0000
     - Near frames reserved for the host
   * - +0x8
     - ``HOST_CAP``
     - RO
     - 0x0000_0000
     - Most near frames the host may hold
   * - +0xC
     - ``HOST_BUDGET_LEFT``
     - RO
     - 0x0000_0000
     - Policy migrations left in this epoch

.. list-table:: Per-host policy registers, host h at 0x0300 + 0x10 * h
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - +0x0
     - ``HOST_THRESHOLD``
     - RO
     - 0x0000_0010
     - Promotion threshold bin of this epoch, 16 when the host is not promoted

.. list-table:: Histogram of the finished epoch, host h bin b at 0x0400 + 0x40 * h + 0x4 * b
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - +0x0
     - ``HIST``
     - RO
     - 0x0000_0000
     - Samples of the finished epoch whose estimate became 2^b (bits 15:0)

.. list-table:: Per-host configuration registers, host h at 0x1000 + 0x100 * h
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - +0x00
     - ``HOST_POOL_BASE``
     - RW
     - 0x0000_0000
     - First pool page of the host's pool range
   * - +0x04
     - ``HOST_POOL_PAGES``
     - RW
     - 0x0000_0000
     - Pages in the host's pool range
   * - +0x08
     - ``HOST_WEIGHT``
     - RW
     - 0x0000_0001
     - Arbitration weight
   * - +0x0C
     - ``HOST_TRACKER_MIN``
     - RW
     - 0x0000_0000
     - Channel trackers reserved for the host
   * - +0x10
     - ``HOST_TRACKER_MAX``
     - RW
     - 0x0000_0000
     - Most channel trackers the host may hold
   * - +0x14
     - ``HOST_LINE_QUOTA``
     - RW
     - 0x0000_0000
     - Remap cache lines per bank
   * - +0x18
     - ``HOST_MSHR_QUOTA``
     - RW
     - 0x0000_0000
     - MSHRs per bank
   * - +0x1C
     - ``HOST_SLOT_LIMIT``
     - RW
     - 0x0000_0000
     - Migration slots in use at once
   * - +0x40 + 0x10 * k
     - ``EXT_BASE_PAGE_LO``
     - RW
     - 0x0000_0000
     - Extent k: first HPA page, bits 31:0
   * - +0x44 + 0x10 * k
     - ``EXT_BASE_PAGE_HI``
     - RW
     - 0x0000_0000
     - Extent k: first HPA page, bits 39:32
   * - +0x48 + 0x10 * k
     - ``EXT_PAGE_COUNT``
     - RW
     - 0x0000_0000
     - Extent k: page count, 0 disables the extent
   * - +0x4C + 0x10 * k
     - ``EXT_POOL_PAGE``
     - RW
     - 0x0000_0000
     - Extent k: pool page of the first HPA page

Control and status
------------------

.. list-table:: ``BUILD`` fields
   :header-rows: 1
   :widths: 12 10 58

   * - Field
     - Bits
     - Meaning
   * - ``HOSTS``
     - 3:0
     - Host ports (8 in the large build, 2 in the small and layout builds)
   * - ``NEAR_CHANS``
     - 7:4
     - Near channels (2 or 1)
   * - ``FAR_CHANS``
     - 11:8
     - Far channels (2 or 1)

``BUILD`` reads 0x0000_0228 in the large build and 0x0000_0112 in the small
and layout builds.

.. list-table:: ``CTRL`` fields
   :header-rows: 1
   :widths: 12 10 10 48

   * - Field
     - Bits
     - Access
     - Meaning
   * - ``ENABLE``
     - 0
     - RW
     - Allows the block to request migrations, for commands and for its own
       policy. Migrations already requested run to their end when it is
       cleared.
   * - ``TABLE_INIT``
     - 1
     - WO
     - Writing 1 starts table-init. The bit reads 0. A write while
       ``STATUS.INIT_BUSY`` is set is ignored.

.. list-table:: ``STATUS`` fields
   :header-rows: 1
   :widths: 14 10 56

   * - Field
     - Bits
     - Meaning
   * - ``INIT_BUSY``
     - 0
     - Table-init is running.
   * - ``INIT_DONE``
     - 1
     - The last table-init finished. Cleared when the next one starts.
   * - ``INIT_REFUSED``
     - 2
     - The last table-init was refused and wrote nothing. Cleared when the
       next one starts.
   * - ``FATAL``
     - 3
     - A table write-back or a free-list line got a memory error. No new
       migration is requested while it is set. Only a reset clears it.

Table-init is refused when ``POOL_PAGES`` exceeds ``FAR_FRAMES`` or 2^29
(0x2000_0000). A refused table-init sets ``INIT_REFUSED`` in the same cycle
as the write and logs a ``TABLE_INIT`` fault whose info is ``POOL_PAGES``.
The release that builds compressed far pages refuses and fills the info by
the rules of `Compressed far pages`_ below instead.
Otherwise ``INIT_BUSY`` is set for the duration of the table writes, then
``INIT_DONE`` is set and the ``INIT_DONE`` interrupt cause is raised.

The status counters below are sampled copies of counters kept elsewhere in the
block.

.. list-table:: Status counters
   :header-rows: 1
   :widths: 22 10 48

   * - Register and field
     - Bits
     - Meaning
   * - ``EPOCH.CURRENT``
     - 1:0
     - Current epoch, the ring index attached to new requests
   * - ``FREE_NEAR.COUNT``
     - 29:0
     - Near frames free for migration, including those never used
   * - ``FREE_FAR.COUNT``
     - 29:0
     - Far frames free for migration, including those never used
   * - ``DFQ_COUNT.COUNT``
     - 29:0
     - Freed frames waiting for their epoch to drain
   * - ``HOST_NEAR_OCCUPANCY.COUNT``
     - 29:0
     - Near frames held by the host's pages, counted at each committed
       migration. Table-init sets it to 0.
   * - ``HOST_RESERVATION.COUNT``
     - 29:0
     - Reservation set by the last accepted ``QUOTA`` command
   * - ``HOST_CAP.COUNT``
     - 29:0
     - Cap set by the last accepted ``QUOTA`` command
   * - ``HOST_BUDGET_LEFT.COUNT``
     - 15:0
     - Migrations that the policy engine may still start on its own for the
       host in this epoch. It is loaded with the ``QUOTA`` budget when the
       command is accepted and again at every epoch advance. Commands do not
       use it.

Interrupts
----------

``irq`` is high while any bit of ``INT_STATUS`` is set together with the same
bit of ``INT_MASK``. Both registers have the fields below.

.. list-table:: ``INT_STATUS`` and ``INT_MASK`` fields
   :header-rows: 1
   :widths: 14 10 56

   * - Field
     - Bits
     - Cause
   * - ``FAULT``
     - 0
     - The fault log is not empty. Set in every cycle in which it holds an
       entry, so clear it after you have emptied the log.
   * - ``CPL``
     - 1
     - The completion queue is not empty. Set in every cycle in which it
       holds an entry.
   * - ``FATAL``
     - 2
     - A fatal error was reported. Set once per error.
   * - ``CREDIT_STALL``
     - 3
     - A host port raised a ``CREDIT_STALL`` fault, whether or not the fault
       found room in the log.
   * - ``INIT_DONE``
     - 4
     - Table-init finished.

Configuration
-------------

Base registers hold a channel page number, which is channel address bits 43:12.

.. list-table:: Configuration fields
   :header-rows: 1
   :widths: 24 10 46

   * - Register and field
     - Bits
     - Meaning
   * - ``TABLE_BASE.PAGE``
     - 31:0
     - First page of the remap table on each near channel
   * - ``NEAR_BASE.PAGE``
     - 31:0
     - Page of near frame 0 on each near channel
   * - ``FAR_BASE.PAGE``
     - 31:0
     - Page of far frame 0 on each far channel
   * - ``NEAR_STACK_BASE.PAGE``
     - 31:0
     - First page of the near free-stack region
   * - ``FAR_STACK_BASE.PAGE``
     - 31:0
     - First page of the far free-stack region
   * - ``DFQ_BASE.PAGE``
     - 31:0
     - First page of the deferred-free region
   * - ``POOL_PAGES.COUNT``
     - 29:0
     - Pool pages, P. Table-init writes entries 0 to P - 1.
   * - ``NEAR_FRAMES.COUNT``
     - 29:0
     - Near frames, at most 2^29 because the frame of a remap entry has 29
       bits. Table-init frees frames 0 to ``NEAR_FRAMES`` - 1.
   * - ``FAR_FRAMES.COUNT``
     - 29:0
     - Far frames, at most 2^29 because the frame of a remap entry has 29
       bits. Table-init maps pool page p to far frame p and frees frames P to
       ``FAR_FRAMES`` - 1.
   * - ``CLASS_SHARE.SHARE``
     - 12:0
     - Migration-class transfers allowed per direction per channel in any
       window of 4,096 cycles. The reset value 512 is one eighth. 0 stops every
       class transfer, the table reads of misses included, so misses wait
       until the share is raised.
   * - ``EPOCH_PERIOD_LOG2.LOG2``
     - 4:0
     - An epoch lasts at least 2^``LOG2`` cycles. The range is 12 to 26. A
       write outside it stores the nearest bound (a write of 5 reads back
       12), so the register always reads the period in use.
   * - ``CREDIT_TIMEOUT.CYCLES``
     - 31:0
     - Cycles a response may wait for a host response credit before a
       ``CREDIT_STALL`` fault. 0 disables the check.
   * - ``SCAN_INTERVAL.CYCLES``
     - 15:0
     - Fewest cycles between the starts of two visits of the cold scanner. 0
       stops the scanner.
   * - ``SAMPLE_LOG2.LOG2``
     - 3:0
     - The hot-page tracker samples one far-tier request in 2^``LOG2``
   * - ``POLICY_CTRL.PROMOTE``
     - 0
     - Promote hot candidates that reach the threshold
   * - ``POLICY_CTRL.SWAP``
     - 1
     - Let a host at its cap demote its coldest page to promote a hotter one
   * - ``SAMPLE_DROPS.COUNT``
     - 31:0
     - Samples dropped since the last read, saturating at 2^32 - 1
   * - ``RATE_BURST.BURST``
     - 5:0
     - B of *Channel sharing* in the interface specification. Each rate
       counter stays within -B W and +B W, where W is the sum of the host
       quanta. 0 acts as 1, and at the bank arbiters a value below 2 acts as
       2. A larger value lets a host that was idle take a longer burst, and
       lengthens the grant bound T(h).
   * - ``RATE_WINDOW.CYCLES``
     - 9:0
     - A host stays within its rate at an arbiter for this many cycles after
       its queue there was last empty. 0 turns the window off.
   * - ``HOST_THRESHOLD.BIN``
     - 4:0
     - Threshold bin of host h
   * - ``HIST.COUNT``
     - 15:0
     - Bin b of host h in the finished epoch

The per-host registers below apply to host h. A host's pool range is
``[HOST_POOL_BASE, HOST_POOL_BASE + HOST_POOL_PAGES)``, and it owns every pool
page in that range. Give each host a range of its own.

.. list-table:: Per-host configuration fields
   :header-rows: 1
   :widths: 24 10 46

   * - Register and field
     - Bits
     - Meaning
   * - ``HOST_POOL_BASE.PAGE``
     - 28:4
     - First pool page of the range. Bits 3:0 read 0, so the range starts on a
       table line.
   * - ``HOST_POOL_PAGES.COUNT``
     - 29:0
     - Pages in the range. 0 gives the host no pages.
   * - ``HOST_WEIGHT.WEIGHT``
     - 7:0
     - Weight in the bank and channel arbiters. 0 counts as 1.
   * - ``HOST_TRACKER_MIN.COUNT``
     - 8:0
     - Trackers of each channel reserved for the host. While the sum over the
       hosts is below the host trackers of a channel (see *Builds* in the
       interface specification), the rest form the shared pool. When the sum
       reaches that count or more, the pool is empty, and a host that holds no
       tracker of the channel can still take one free tracker from the unused
       reservations. A reserved host can then find up to one of its trackers
       on loan to each such host until that request completes. The sum is
       registered, so lending starts or stops one cycle after a write.
   * - ``HOST_TRACKER_MAX.COUNT``
     - 8:0
     - Most trackers of each channel the host may hold. 0 means no limit.
   * - ``HOST_LINE_QUOTA.COUNT``
     - 15:0
     - Remap cache lines per bank the host keeps when others need room. A fill
       of a host that holds this many lines in the bank replaces the host's
       own least recently used line of the set (pseudo-LRU) when the set holds
       one and has no free way. Other hosts' fills replace the lines of a host
       above its quota first. 0 turns both rules off.
   * - ``HOST_MSHR_QUOTA.COUNT``
     - 5:0
     - MSHRs per bank the host may hold. 0 means no limit.
   * - ``HOST_SLOT_LIMIT.COUNT``
     - 4:0
     - Migration slots that the host's pages may hold at once. 0 means no
       limit.
   * - ``EXT_BASE_PAGE_LO.PAGE``
     - 31:0
     - HPA page bits 31:0 of the extent's first page (HPA bits 43:12)
   * - ``EXT_BASE_PAGE_HI.PAGE``
     - 7:0
     - HPA page bits 39:32 of the extent's first page (HPA bits 51:44)
   * - ``EXT_PAGE_COUNT.COUNT``
     - 29:0
     - Pages in the extent. 0 disables it.
   * - ``EXT_POOL_PAGE.PAGE``
     - 28:0
     - Pool page that the extent's first page maps to

Commands
--------

You give a command by writing its arguments and then writing ``CMD`` with the
opcode and an identifier of your choice. The write to ``CMD`` pushes the
opcode, the identifier and the current argument registers into the command
queue, whose depth is given under *Builds* in the interface specification.
The argument registers keep their values, so you only rewrite those that
change. Each
command later puts one entry with its identifier and a status into the
completion queue, which you read from ``CPL``. The completion queue is as deep
as the command queue, and a command leaves the command queue only while the
completion queue has room for every command already taken, so commands wait
while you leave completions unread. Commands start in queue order, but a
command that starts a migration completes when the migration ends, so
completions can come back in another order.

.. list-table:: Command argument fields
   :header-rows: 1
   :widths: 24 10 46

   * - Register and field
     - Bits
     - Meaning
   * - ``CMD_PAGE.PAGE``
     - 28:0
     - Pool page for ``PIN``, ``UNPIN`` and ``DEMOTE``
   * - ``CMD_TARGET.HOST``
     - 2:0
     - Host for ``QUOTA``
   * - ``CMD_TARGET.TIER``
     - 8
     - Tier for ``PIN``: 0 near, 1 far
   * - ``CMD_RESERVE.COUNT``
     - 29:0
     - Near reservation for ``QUOTA``
   * - ``CMD_CAP.COUNT``
     - 29:0
     - Near cap for ``QUOTA``
   * - ``CMD_BUDGET.COUNT``
     - 15:0
     - Migrations per epoch for ``QUOTA``

.. list-table:: ``CMD`` fields
   :header-rows: 1
   :widths: 12 10 58

   * - Field
     - Bits
     - Meaning
   * - ``OP``
     - 2:0
     - Opcode: 1 ``PIN``, 2 ``UNPIN``, 3 ``DEMOTE``, 4 ``QUOTA``
   * - ``ID``
     - 15:8
     - Identifier returned in the completion

A write to ``CMD`` with any other opcode gets ``pslverr`` and pushes nothing. A
write to ``CMD`` while the queue is full is dropped without an error and sets
``QUEUE_STATUS.CMD_OVERFLOW``.

.. list-table:: ``QUEUE_STATUS`` fields
   :header-rows: 1
   :widths: 14 10 10 46

   * - Field
     - Bits
     - Access
     - Meaning
   * - ``CMD_SPACE``
     - 7:0
     - RO
     - Free entries in the command queue. It reads the queue depth after
       reset.
   * - ``CPL_COUNT``
     - 15:8
     - RO
     - Entries in the completion queue
   * - ``FAULT_COUNT``
     - 23:16
     - RO
     - Entries in the fault log
   * - ``CMD_OVERFLOW``
     - 31
     - W1C
     - A command was dropped because the queue was full

.. list-table:: ``CPL`` fields
   :header-rows: 1
   :widths: 12 10 58

   * - Field
     - Bits
     - Meaning
   * - ``OP``
     - 2:0
     - Opcode of the command
   * - ``STATUS``
     - 6:4
     - Completion status, see below
   * - ``ID``
     - 15:8
     - Identifier of the command
   * - ``VALID``
     - 31
     - The entry is valid. A read that returns ``VALID`` set pops the entry. A
       read of an empty queue returns 0.

.. list-table:: Completion status codes
   :header-rows: 1
   :widths: 8 20 52

   * - Code
     - Name
     - Meaning
   * - 0
     - ``DONE``
     - The command took effect
   * - 1
     - ``BUSY``
     - A migration would be needed but cannot be requested now
   * - 2
     - ``PINNED``
     - The page is pinned
   * - 3
     - ``UNKNOWN_PAGE``
     - No host owns the page, or ``UNPIN`` of a page that is not pinned
   * - 4
     - ``PIN_FULL``
     - The pin table is full
   * - 5
     - ``BELOW_RESERVE``
     - The command would take the host below its reservation
   * - 6
     - ``INFEASIBLE``
     - Not enough near frames, or a host that the build does not have
   * - 7
     - ``FAILED``
     - The migration was aborted or refused

Each command runs the checks of its row in the order given, and the first that
holds gives the status. The owner of a page is the host whose pool range
contains it. In the rules below, for the owner or the ``QUOTA`` host:

* O is ``HOST_NEAR_OCCUPANCY``, R the reservation and C the cap.
* N is the number of its migrations to near that are requested and not yet
  ended, and F the number of its migrations to far.
* The headroom of host h is the smaller of C - (O + N) and ``FREE_NEAR`` minus
  the sum, over every other host g, of the part of R\ :sub:`g` not covered by
  O\ :sub:`g` + N\ :sub:`g`.
* A migration can be requested when ``CTRL.ENABLE`` is set,
  ``STATUS.FATAL`` is clear and fewer migrations than the build has migration
  slots are requested and not yet ended.

.. list-table:: Command checks
   :header-rows: 1
   :widths: 12 68

   * - Command
     - Checks and result
   * - ``PIN``
     - ``UNKNOWN_PAGE`` if no host owns the page. ``PINNED`` if the page is
       pinned. If a migration of the page is requested or running, the command
       waits until it ends and then runs its checks again. ``BUSY`` if a
       migration cannot be requested. ``PIN_FULL`` if the pin table is
       full. ``INFEASIBLE`` for a pin to near when the headroom is below 1.
       Otherwise the page is pinned and a migration to the tier is requested.
       The command completes ``DONE`` when the migration commits or finds the
       page already in the tier. If the migration is aborted or refused, the
       pin is removed and the command completes ``FAILED``.
   * - ``UNPIN``
     - If a migration of the page is requested or running, the command waits
       until it ends. ``UNKNOWN_PAGE`` if the page is not pinned. Otherwise
       the pin is removed, ``DONE``.
   * - ``DEMOTE``
     - ``UNKNOWN_PAGE`` if no host owns the page. ``PINNED`` if the page is
       pinned. ``BUSY`` if a migration of the page is requested or running, or
       if a migration cannot be requested. ``BELOW_RESERVE`` if O - F - 1 < R.
       Otherwise a migration to far is requested. It completes ``DONE`` when
       the migration commits or finds the page already far, and ``FAILED``
       when it is aborted or refused.
   * - ``QUOTA``
     - ``INFEASIBLE`` if the host is not below ``BUILD.HOSTS``.
       ``BELOW_RESERVE`` if the cap is below the reservation. ``INFEASIBLE``
       if the sum of every host's reservation, with the new one in place of
       the host's own, exceeds ``NEAR_FRAMES``, or if the cap exceeds
       ``NEAR_FRAMES``. Otherwise the reservation, cap and budget take effect
       at once, ``HOST_BUDGET_LEFT`` is loaded with the budget, and the
       command completes ``DONE``. A cap below O is accepted.

Note that a pin to near needs a headroom of 1 even when the page is already
near, because the block learns the page's tier only from the migration. A
waiting ``PIN`` or ``UNPIN`` holds back the commands behind it. Table-init
removes every pin.

Fault log
---------

Faults reported anywhere in the block are collected in the fault log, whose
depth is given under *Builds* in the interface specification. You read one
entry as three registers: ``FAULT`` first, then ``FAULT_INFO_LO``, then
``FAULT_INFO_HI``, whose read pops the entry. When ``FAULT.VALID`` reads 0 the
log is empty, and the other two registers read 0 and pop nothing.

.. list-table:: ``FAULT`` fields
   :header-rows: 1
   :widths: 12 10 58

   * - Field
     - Bits
     - Meaning
   * - ``CODE``
     - 3:0
     - Fault code, as listed in *Groix-MTC interface specification*
   * - ``HOST``
     - 6:4
     - Host of the request. For a fault that no request raised, the owner of
       the page (``COPY``), of the miss (``TABLE_READ``) or of the written-back
       line (``TABLE_WRITE``), and 0 otherwise.
   * - ``TAG``
     - 15:8
     - Tag of the request. For a fault that no request raised, 0, except for
       ``LIST``, whose tag gives the list in bits 1:0 (0 near stack, 1 far
       stack, 2 deferred-free queue) and a write in bit 2. Bit 3 marks a freed
       frame dropped because the deferred-free queue was full (``TAG`` 0x0A,
       info 0). That can happen only while near memory holds back the
       queue's line writes, and the frame is not handed out again until the
       next table-init.
   * - ``VALID``
     - 31
     - The log holds an entry

.. list-table:: Info and lost-fault fields
   :header-rows: 1
   :widths: 24 10 46

   * - Register and field
     - Bits
     - Meaning
   * - ``FAULT_INFO_LO.INFO``
     - 31:0
     - Info bits 31:0
   * - ``FAULT_INFO_HI.INFO``
     - 11:0
     - Info bits 43:32
   * - ``FAULT_LOST.COUNT``
     - 15:0
     - Faults lost since the last read of this register, saturating at
       65,535. A read returns the count and clears what it returned. The
       count trails a loss by up to three cycles, and a loss that a read
       does not return is counted toward the next read.

Every unit that reports faults has a one-entry buffer in front of the log. The
log takes one fault per cycle from these buffers, in round-robin order among
the buffers that hold one, while it has room. A fault that arrives while its
unit's buffer is full and is not being taken into the log in that cycle is
lost and counted in ``FAULT_LOST``. The faults of one unit therefore enter the
log in the order they were reported, and when the log is full the oldest
faults are kept.

The table walker of each bank reports one fault per cycle from small queues
of its own: two faults for each near channel and two for misses that find
every way of their set locked. It can receive a table fault on each near
channel in every cycle, so when table accesses fail on both near channels for
several cycles in a row, a fault that finds its queue full is lost and is
counted in ``FAULT_LOST`` as well.

Each memory channel queues the ``HOST_MEM`` faults of reads and of writes in
two queues of two entries and passes on one fault per cycle. When host reads
and writes fail together for several cycles, a fault that finds its queue full
is lost and counted in ``FAULT_LOST``. The epoch manager reports one ``LIST``
fault per cycle. When list lines fail on several near channels in one cycle,
or a list line fails in the cycle in which the deferred-free queue
overflows, the faults behind the reported one are lost and counted.

Compressed far pages
--------------------

The RTL of this release does not implement compressed far pages yet, and until
it does every register of this section is unmapped, so an access to one gets
``pslverr``, a write to it is ignored and a read of it returns 0. The feature
itself is specified under *Compressed far pages* in the interface
specification, and ``sw/gx_regs.h`` gives these offsets and fields in a block
of their own.

.. list-table:: Global registers of compressed far pages (not implemented in this release)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0024
     - ``FREE_COMP``
     - RO
     - 0x0000_0000
     - Free compressed frames
   * - 0x0028
     - ``COMP_RESTARTS``
     - RC
     - 0x0000_0000
     - Compressing demotions restarted as plain demotions
   * - 0x002C
     - ``COMP_EXPANSIONS``
     - RC
     - 0x0000_0000
     - Expansions requested
   * - 0x0030
     - ``CAPACITY_ERRORS``
     - RC
     - 0x0000_0000
     - Writes refused for lack of a frame
   * - 0x00C0
     - ``COMP_BASE``
     - RW
     - 0x0000_0000
     - Compressed frame base page
   * - 0x00C4
     - ``COMP_FRAMES``
     - RW
     - 0x0000_0000
     - Compressed frame count
   * - 0x00C8
     - ``COMP_STACK_BASE``
     - RW
     - 0x0000_0000
     - Compressed free-stack region base page

.. list-table:: Per-host far status registers, host h at 0x0280 + 0x10 * h (not implemented in this release)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - +0x0
     - ``HOST_FAR_OCCUPANCY``
     - RO
     - 0x0000_0000
     - Far frames the host holds
   * - +0x4
     - ``HOST_COMP_OCCUPANCY``
     - RO
     - 0x0000_0000
     - Compressed frames the host holds

.. list-table:: Per-host compression registers, host h at 0x1000 + 0x100 * h (not implemented in this release)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - +0x20
     - ``HOST_COMP_CTRL``
     - RW
     - 0x0000_0000
     - Compression enable
   * - +0x24
     - ``HOST_FAR_RESERVE``
     - RW
     - 0x0000_0000
     - Far frames reserved for the host

The per-host registers follow the rule of the other per-host registers and
exist only for hosts below ``BUILD.HOSTS``. Base registers hold a channel page
number, as in *Configuration*.

.. list-table:: Fields of compressed far pages (not implemented in this release)
   :header-rows: 1
   :widths: 24 10 46

   * - Register and field
     - Bits
     - Meaning
   * - ``FREE_COMP.COUNT``
     - 29:0
     - Compressed frames free for demotion, including those never used
   * - ``COMP_RESTARTS.NO_FIT``
     - 15:0
     - Compressing attempts ended by a line that fits no code, since the last
       read, saturating at 65,535
   * - ``COMP_RESTARTS.RETURNS``
     - 31:16
     - Compressing attempts ended by 64 line returns, since the last read,
       saturating at 65,535
   * - ``COMP_EXPANSIONS.COUNT``
     - 31:0
     - Expansions that the policy engine requested since the last read,
       saturating at 2^32 - 1
   * - ``CAPACITY_ERRORS.COUNT``
     - 31:0
     - Writes answered with a ``CAPACITY`` fault since the last read,
       saturating at 2^32 - 1. A fault lost on the way to the log is counted
       too.
   * - ``COMP_BASE.PAGE``
     - 31:0
     - Page of compressed frame 0 on each far channel. Two compressed frames
       share a page.
   * - ``COMP_FRAMES.COUNT``
     - 29:0
     - Compressed frames. 0 turns compression off. Table-init is refused
       above 2^29.
   * - ``COMP_STACK_BASE.PAGE``
     - 31:0
     - First page of the compressed free-stack region
   * - ``HOST_FAR_OCCUPANCY.COUNT``
     - 29:0
     - Far frames held by the host's pages, not counting compressed frames.
       Loaded by table-init and counted at each committed migration. Run
       table-init after a change of a pool range, or the count is undefined.
   * - ``HOST_COMP_OCCUPANCY.COUNT``
     - 29:0
     - Compressed frames held by the host's pages. Loaded by table-init and
       counted at each committed migration. Run table-init after a change of
       a pool range, or the count is undefined.
   * - ``HOST_COMP_CTRL.ENABLE``
     - 0
     - Demotions of the host's pages take a compressed frame when one is
       free. A write applies to demotions requested after it.
   * - ``HOST_FAR_RESERVE.COUNT``
     - 29:0
     - Far frames reserved for the host. Keep the sum over the hosts within
       ``FAR_FRAMES``, which the block does not check.

The fault log takes two more codes with this feature, 11 ``CAPACITY`` and 12
``LINE_LOST``, whose info the interface specification gives. A ``LINE_LOST``
fault raises the ``FATAL`` interrupt cause and leaves ``STATUS.FATAL`` clear.
``FREE_FAR`` keeps counting plain far frames only, and leaves out the frames
that the deferred-free queue hands to waiting migrations. ``DFQ_COUNT`` counts
waiting frames of all three kinds.

Table-init is refused, and its ``TABLE_INIT`` fault filled, by the rules of
*Configuration and table-init* in the interface specification. Info bit 32,
which marks a refusal for ``COMP_FRAMES``, is ``FAULT_INFO_HI`` bit 0.

The commands change in two ways. A ``DEMOTE`` that would be a plain demotion,
or a ``PIN`` to far, completes ``FAILED`` at once when the far reservations
give the owner no far frame, free or coming. This holds also for a page that
is already far, because the block learns the page's tier only from the
migration. A ``QUOTA`` that cuts a cap below the host's near occupancy is
accepted as before, but its cap demotions can wait without bound when neither
a far frame nor a compressed frame is given to them. *Far reservations* in the
interface specification gives the conditions under which they end.
