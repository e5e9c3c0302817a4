Groix-MTC verification plan
===========================

The top-level testbench drives the block only at its ports, as the system
would. Each host port is driven by a host agent, each AXI4 channel ends in a
memory model, and an APB4 requester with a register layer programs the block.
A transaction-level reference model predicts every host response, and at
quiescent points it checks the remap table, the placement of host data and the
quota accounting through the backdoor of the memory models. The tests and the
model are written from *Groix-MTC interface specification* and *Groix-MTC
registers*, without reference to the RTL.

.. code-block:: text

   gx_tb_host x H ---- host ports ----+
                                      |
   gx_tb_apb -------- APB4 ---------- gx_top_large / gx_top_small ---- AXI4 ---- gx_tb_axi_mem x 4
                                      |                                               |
   gx_tb_monitor (latency) ----------+                                   sparse memory, rules,
                                                                         backdoor
   gx_ref_model: shadow memory, pending requests, remap and quota checks

Testbench
---------

.. list-table:: Testbench files
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/tb/tb.sv``
     - Top module ``tb``: clock, reset, the block, agents, memory models,
       monitors and watchdogs
   * - ``dv/tb/gx_tb_env.sv``
     - Test library: register access, configuration sequence, commands, fault
       log, page moves and the checks at quiescence
   * - ``dv/tb/gx_tb_host.sv``
     - Host agent: request credits, tags, directed and random requests, drops,
       response credits with withholding, flush
   * - ``dv/tb/gx_tb_axi_mem.sv``
     - AXI4 memory model of one channel
   * - ``dv/tb/gx_tb_apb.sv``
     - APB4 requester
   * - ``dv/tb/gx_tb_regs_pkg.sv``
     - Register layer: addresses, fields, reset values and write masks
   * - ``dv/tb/gx_tb_monitor.sv``
     - Hit-path and response-path latency monitors
   * - ``dv/tb/gx_tb_pkg.sv``
     - Controls of the agents and memories, and the usual configuration
   * - ``dv/tb/gx_tb_class_check.sv``
     - Class share checker
   * - ``dv/tb/gx_check_pkg.sv``
     - Check counters, cover points and the closing summary
   * - ``dv/tb/gx_tb_loopback.sv``
     - Loopback stand-in with the ports of the block, for self-tests of the
       testbench
   * - ``dv/model/gx_ref_model.sv``
     - Reference model
   * - ``dv/tests/gx_test_*.sv``
     - Test programs, one module each, picked with ``+test=NAME``

The build is chosen by the file list. ``dv/top.f`` compiles the large build,
``dv/tb/top_small.f`` the small one and ``dv/tb/top_layout.f`` the layout
build (see `Gate-level checks`_). ``dv/tb/top_odd.f`` compiles the test top
``gx_top_odd``, whose configuration takes values that are not powers of two
(*Configuration* in the microarchitecture), and ``main`` and ``random`` run on
it as ``gx_top_main_odd`` and ``gx_top_random_odd``. ``dv/tb/loopback.f`` and
``dv/tb/loopback_small.f`` replace the block by the loopback stand-in, which
sends host h to channel h mod 4 (or mod 2) at its own line address. Every test
ends with a line ``N passed, N failed`` and fails the run with ``$fatal`` when
a check failed or when no check ran. ``dv/tests/top.list`` lists every test
in the format of ``dv/tests.list``, and ``make test`` runs such a list on the
simulator.

Host agent
~~~~~~~~~~

The agent counts request credits and sends only with one, picks a free tag at
random, or the tag freed last when a test asks for it, and sends directed
requests in order or random reads, full writes and
partial writes over the regions a test gives it. It gives 16 response credits
after reset and after each flush, by default, and returns one per response,
withholding each return with a programmable probability or holding all of
them. A test can also ask it to send a request that the block must drop: with
a busy tag, without a credit (once the port has been starved for 8 cycles), or
during flush. A request can be held on the port through reset and its first
cycle, to check that it is ignored.

The agent checks at the port that at most 16 credits are held, that no credit
is returned in the first cycle after reset or while the block sees the flush,
that no response comes without a response credit or during flush, that
``flush_done`` is low without ``flush_req``, and that no output is unknown.

Memory model
~~~~~~~~~~~~

Each channel holds a sparse memory of 64-byte lines. A line that was never
written reads as a pseudo-random pattern of the channel and address, so that
the model can predict data that nobody wrote. The model answers at most one R
beat and one B per cycle, accepts up to 256 reads and 256 writes, and returns
data about 40 cycles (near) or 120 cycles (far) after the request, with
programmable jitter, extra write-response delay and ready backpressure.

In order mode, a write lands when it is accepted and a read samples memory when
it is accepted, and the oldest due response goes first, so that a transaction
held back by a delay rule lets younger ones pass. In reorder mode, a write lands
when its response is sent and a read samples memory when its beat is sent, and
both are picked at random among those due. Reads then pass earlier writes, and two writes with different IDs
to one line land in either order, as AXI allows. Transactions of one ID keep
their order in both modes. Each transaction keeps the mode in force when it
was accepted, so a test may change the mode while transactions are in flight.
A test can also refuse AW more often than W, so that write data often arrives
ahead of its address.

Address rules add an error response (``SLVERR`` or ``DECERR``), an extra delay,
or both, to reads or writes of a line range, optionally for the first few
accesses only. Each rule counts the accesses it has met, which the tests use to
see a copy or a table access happen. The backdoor reads and writes lines
directly. A reset drops everything in flight and keeps the content.

The model checks the manager side of the channel: valid and payload held until
ready, single 64-byte beats with ``len`` 0, ``size`` 6, ``burst`` INCR and the
other fields 0, ``last`` on every W, no unknown bit in the strobe or in an
enabled byte of W, no ID reused before its response, nothing raised in reset or
in the first cycle after it, and ``r_ready`` and ``b_ready`` high at all other
times.

For the analysis of a failure, ``+trace_first=N`` and ``+trace_last=M`` print
every host request and response and every AR, AW, W, R and B handshake of the
cycles from N to M.

Reference model
~~~~~~~~~~~~~~~

The model keeps a shadow copy of every host line that a test touched, by host
and line address, with a mask of the bytes it knows. A request takes effect in
the model when the agent sends it, which is the order in which the port
accepts it. A write merges its enabled bytes. A read records the shadow
content as its expected data. This is exact under the ordering rules, because
requests of one host to one line take effect in arrival order and hosts never
share a page.

The model mirrors the registers that the tests program and translates each
request through the extents and the pool range, so it predicts ``ADDR_ERROR``
for a firewall miss. A test marks the host lines whose memory location it has
made fail, and the model then expects ``MEM_ERROR`` and forgets the bytes that
a failed write may or may not have changed. The initial content of a line is
the pattern of its table-init location (far frame p for pool page p). After a
reset, the content of a page is known again only for pages that the test
preloads through the backdoor.

The model also keeps where each page lives. Pages start on far frame p. When a
migration has completed, the test makes the page unique by writing it, then
searches the destination tier for the one frame that holds every known line,
checks that no other page has that frame, and records it.

For tests that sample every far access and know where every page lives, the
model also counts far accesses as the hot-page tracker does. It keeps the
count-min sketch of each far channel, which raises only the smallest of a
page's four counters on each sample, and the histogram and candidate table of
each host, and moves them to the finished epoch when the test sees ``EPOCH``
advance. From the finished histogram and the headroom it gives the value that
``HOST_THRESHOLD`` must read.

The model keeps the history of ``CLASS_SHARE`` as the APB writes and resets
set it, and gives the most class transfers that a window of 4,096 cycles may
hold: the largest share in effect at any cycle of the window, at most 2048.
The class share checker follows the APB writes, counts the class AR and AW
handshakes of each channel over the last 4,096 cycles, and compares them
with that limit at every handshake.

While the policy engine runs, the tests read ``HOST_NEAR_OCCUPANCY`` of every
host every few hundred cycles (once an epoch in ``zipf``) and hand it to the
model. A host may be over its
cap only after a cut, and only while falling. A cut host is never demoted below
its cap, and a host within its cap loses near frames only through its own
commands, or through its own swaps down to its reservation when the test
expects it to swap.

.. list-table:: What is checked where
   :header-rows: 1
   :widths: 35 65

   * - Check
     - Where
   * - One response per accepted request, with its tag, op, status and data;
       none for a dropped request or after a flush; data 0 in write and error
       responses
     - Reference model, on each response; test end, for requests still
       outstanding
   * - Read data is the last write of the host to the line
     - Reference model, on each read response
   * - Every host line is in the frame its page occupies
     - Reference model at quiescence, through the backdoor
   * - Every page on exactly one frame, no frame on two pages, migrating bits
       clear, frames inside their tier, table entries where the model expects
     - Reference model at quiescence, on the table read through the backdoor
       after a sweep of the remap cache
   * - Near occupancy never over the cap (except falling after a cut), never
       demoted below the reservation, never lost without a command, a cut or
       a swap of the host itself, equal to ``HOST_NEAR_OCCUPANCY``
     - Reference model and ``check_quiescent``, and while traffic runs in
       ``tiering``, ``zipf`` and the cut of ``corners``
   * - Credits, response credits, flush and reset behaviour at the host port
     - Host agent
   * - No wrong, extra or early response at a host port (four tags), and
       exactly one response within 15 cycles of the request when the bank
       side, the memory and the host each wait at most 2 cycles (two tags)
     - Formal proof of the host port at the proof size, unbounded
       (``make formal``, ``formal/README.rst``), and the same checks in the
       front-end unit test (``make test TEST_LIST=formal/props.list``)
   * - Grant bound :math:`T_b(h)` of the bank arbiters (*Channel sharing*)
     - Formal proof of the bank arbiter at the proof size, unbounded, with two
       hosts and weights, ``RATE_BURST`` and ``RATE_WINDOW`` below 3
       (``make formal-bank``, not in CI, ``formal/README.rst``)
   * - AXI4 rules and reset behaviour of the channels
     - Memory model
   * - Zero wait states on APB, one wait state across the end of reset,
       ``pready`` low in reset
     - APB requester
   * - At most 12 cycles from host request to AR or AW on a remap-cache hit,
       at most 4 from R beat to host response
     - Latency monitors, armed by ``gx_test_latency``
   * - Class transfers (``qos`` 1) of one channel and direction in any
       4,096 cycles at most ``CLASS_SHARE`` (2048 above that), and a window
       that contains a change of the share at most the larger share
     - Class share checker, in every top-level test on the block, with the
       share history kept by the reference model
   * - No response at all for 50,000 cycles with requests outstanding, or a
       run over 2,000,000 cycles
     - Watchdogs in ``tb``

The table in memory is current only for lines that are not cached. Before the
table check, ``check_quiescent`` therefore reads one line of each of twice as
many table lines as the remap cache holds, from a sweep extent that the last
host owns, which pushes every other line out of the cache and so writes back
every changed one. This relies on least-recently-used replacement when no
host is over its line quota.

Tests
-----

Each test runs on both builds with a fixed seed, which the test runner derives
from the test name. Random stimulus comes from ``$urandom`` of that seed.

.. list-table:: Tests
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it does
   * - ``loopback``
     - Testbench self-test on the loopback stand-in: directed and random
       traffic with in-order and reordering memory, backpressure and
       withheld response credits, a host holding all credits, errors, busy-tag,
       no-credit and flush drops, a flush in mid-traffic, and a reset in
       mid-traffic with a request held across its end
   * - ``mem_model``
     - Memory model self-test: backdoor, latency, partial writes, writes of two
       IDs landing in both orders, reads ahead of writes, same-ID order, error
       and delay rules, 256 reads in flight, reset with reads outstanding, and
       the ID-reuse check firing on a planted fault
   * - ``regs``
     - Reset value, write mask and byte strobes of every register, read-only
       and unmapped accesses, registers of missing hosts, the epoch period
       bounds, refused opcodes, table-init refused for a pool over the far tier
       or over 2^29 pages, the ``TABLE_INIT`` fault, interrupt causes and mask,
       and the table that table-init writes
   * - ``reset``
     - A request on every port and an APB read held across the end of reset,
       16 credits per host, first accesses in the first cycle a credit allows,
       firewall errors before configuration with no memory access, then three
       resets in mid-traffic with a migration running, each followed by a new
       bring-up and traffic
   * - ``main``
     - Configuration sequence, reads and writes through misses and hits on the
       far channels, firewall errors (outside every extent, past the pool
       range, overlapping extents), promotions with concurrent traffic until
       both near channels hold a page, a forced demotion into the far frame
       freed by a promotion once it is reclaimed, and the free counts after
       the deferred-free queue drains
   * - ``random``
     - Random traffic on every host in four phases of random memory timing,
       backpressure, credit withholding and request mix, random weights,
       tracker limits, line and MSHR quotas and slot limits, and random
       ``PIN``, ``UNPIN`` and ``DEMOTE`` commands whose completion status the
       test predicts
   * - ``flush``
     - Flush of each port alone in mid-traffic, with a request during flush,
       data in memory at ``flush_done`` and 16 credits after it; busy-tag and
       no-credit drops with their faults; a credit stall with its fault and
       interrupt while epochs advance, ended by a flush; a flush of the owner
       while its page migrates
   * - ``flush_tags``
     - Every host flushed alone while the others run random traffic, then all
       hosts at once, each with 48 distinct tags outstanding: half of them held
       1,500 cycles in memory and the rest answered, with responses waiting for
       credits. During the flush a request with one of those tags is dropped
       with a single ``FLUSHING`` fault. The memory lands writes when it
       answers them, and at ``flush_done`` every write must be in memory. The
       port is released at once or 300 cycles later, and each tag is sent again
       at the first credits with the other op, half to its old line, and one
       outstanding tag is reused in the cycle of its response. Each of these
       requests must be answered once with the model's data, with no
       ``TAG_BUSY`` fault and no response left over from before the flush
   * - ``errors``
     - ``SLVERR`` and ``DECERR`` on host accesses, an error on a table read,
       an error on a copy read (abort, page left in place, destination freed,
       pin removed), and an error on a table write-back (locked line, fatal
       status and interrupt, no new migration, host traffic continues)
   * - ``corners``
     - The corner cases of the requirements, listed below
   * - ``review``
     - The cases of the design review, listed below
   * - ``latency``
     - Hits one at a time on far and near pages of every host, with both
       latency monitors armed
   * - ``commands``
     - Every check of ``QUOTA``, ``PIN``, ``UNPIN`` and ``DEMOTE``, the
       64-entry pin table, completions out of order, and command queue
       overflow behind a waiting ``UNPIN``
   * - ``dfq``
     - 80 pins in one epoch, so that the deferred-free queue and then the far
       free stack spill to near memory and fill back; demotions that take the
       freed frames; an error on a deferred-free line
   * - ``init_state``
     - Reset, bring-up, traffic and a migration. Run it with the simulator's
       random initial state for the block.
   * - ``tiering``
     - Every far access sampled, one at a time on pages below 1,024, each sent
       once the one before it has been accepted by its far memory, so that no
       two translations to far frames fall in one cycle: the
       histograms of two epochs of random counts and of an empty epoch, bin by
       bin, with ``HOST_THRESHOLD`` for headrooms set by caps and another
       host's reservation, and ``SAMPLE_DROPS`` at 0; 700 reads of one page
       at one sample in four; the candidate table filled and replaced in a
       known order, then promoted in full. Promotion by a host with budget and
       headroom, none without either, at most the cap, at most one a host per
       epoch with a budget of one, and pinned pages left in place. Swaps at the
       cap with the cold scanner running, none below the reservation or with
       a budget of one, and no other host's page demoted
   * - ``sketch``
     - Every far access sampled on 256 pages of host 0 (m * 1024 + x, with m
       and x below 16), which share counters in every row of the sketch.
       Random counts of 1 to 16 a page, one access every 12 cycles in one
       epoch, drawn so that the histogram and the candidate set differ from
       those of a sketch that raises every counter. The histograms of every
       host and ``HOST_THRESHOLD`` must match the model, and promoting every
       candidate with a cap and budget of 64 must move exactly the model's 64
       candidates to near
   * - ``zipf``
     - Zipf 0.99 reads with automatic promotion, and the share of reads
       served from the near tier after eight epochs, counted at the near
       channels. It runs two hosts of 1,024 pages by default and every host
       with 65,536 pages with ``+zipf_full``. Reads are counted as they
       complete on the channels, by host and tier. Every epoch it reports,
       for each host, the near and far reads with the far reads split by
       cause, the promotions, demotions and swaps, the share of the host's
       reads that its near pages take against the hottest pages of the same
       number, and the hot candidates offered with the first reason that held
       each back. It also fails if the classes of far reads do not add up or
       a read or copy reaches a frame whose page it cannot tell
   * - ``isolation``
     - Large build only. Victims' bandwidth and latency under an aggressor,
       their share of the near channels and the class share, as described in
       `Performance tests`_
   * - ``throughput``
     - Large build only. Sustained translation rate on remap-cache hits, as
       described in `Performance tests`_
   * - ``weights``
     - Every host backlogged on far channel 0 with weights 1, 1, 2, 2, 4, 4, 8,
       8 (1 and 3 on the small build), first with reads and then with writes,
       and each host's share of the channel's grants, as described in
       `Arbitration tests`_
   * - ``alone_then_all``
     - One host alone at full rate, then every host backlogged on one far
       channel, and the longest gap between grants of each host against the
       bound T(h) of *Channel sharing*, as described in `Arbitration tests`_
   * - ``table_backlog``
     - A victim's misses while an aggressor's table reads fill the class, each
       answered within a bound derived from *Channel sharing*, as described in
       `Arbitration tests`_
   * - ``share_change``
     - ``CLASS_SHARE`` lowered from 2048 to 128 once 64 lines are copied,
       and raised to 1024 6,000 cycles later, with eight pins on both far
       channels and traffic from every host on the migrating pages. The class
       share checker applies the rule for windows that contain a change, and
       copies must run at each share.
   * - ``slots16``
     - All 16 migration slots busy at once under traffic from every host, one
       aborted by a copy error, then the copy rate at shares 512 and 2048, as
       described in `Migration tests`_
   * - ``drain_wait``
     - A pin sent while 15 slots copy and one drains, which must wait for the
       drain and complete ``DONE``, and a pin sent while all 16 slots copy,
       which must complete ``BUSY``, as described in `Migration tests`_
   * - ``reclaim``
     - On the layout and small builds, one page promoted and unpinned in each
       of ten epochs, with ``FREE_FAR`` and ``DFQ_COUNT`` checked after every
       advance against the frames freed two or more advances before, then
       promotions and demotions back to back past the list sizes, with no
       fault, no fatal status and every frame accounted for at the end
   * - ``wb_fail``
     - 34 table lines of one set made dirty, then every table write answered
       ``SLVERR`` and bursts of 16 and 32 misses into that set. Every request
       is answered once, the failed lines stay readable, later misses of the
       locked set get ``MEM_ERROR``, and faults logged and lost match the
       failures
   * - ``tracker_min``
     - ``HOST_TRACKER_MIN`` summing to the host trackers of a channel and
       above (224 for one host, 511, 224 split over all hosts) while other
       hosts read, each of whose reads must be answered, with a pin running
   * - ``fault_lost``
     - Bursts of failing reads and writes held in memory and returned in the
       same cycles, then random traffic with every far access failing. The
       ``MEM_ERROR`` responses must equal the ``HOST_MEM`` faults logged plus
       ``FAULT_LOST``
   * - ``hot_lines``
     - Every host on one table line of its own, four lines of each of six
       pages, in four rounds of 200 requests a host sent as fast as credits
       allow, many of them reads and writes of one line back to back. Before
       each round and halfway through it, the last host reads ten table lines
       of the bank of each host's line, a multiple of banks times sets apart,
       which now and then pushes a hot line out of the cache, so that its next
       fill carries a read or a write. It then does the same for its own line
       eight more times, 60 to 300 cycles apart. Pins, unpins and demotions
       run throughout, half of them on the last host's pages, and a random
       host is flushed in half of the rounds, with the lines of its unmoved
       pages checked in memory at ``flush_done``. Tags are taken newest freed
       first in three rounds of four, and a request is often sent in the cycle
       of the response of its tag, to the same line. Random memory timing,
       with the latency of half the channels cut to 4 cycles or more,
       reordering, AW refused more often than W on a third of the channels,
       and withheld response credits. Every response is checked
       by the model, and the test reports the table reads of each host's
       line and requires one more than the cold misses. ``+hot_rounds``,
       ``+hot_requests``, ``+hot_pages`` and ``+hot_lines_per_page`` change
       its size, and ``+hot_commands=0`` and the like turn parts of the
       stimulus off to reduce a failure
   * - ``tags``
     - Requests that reuse a tag in the cycle of its response, reads and
       writes, to the same line and to another, a busy-tag drop, and a host
       with all 256 tags outstanding, behind slow memory with reads only,
       writes only and one write in four, and once with its response credits
       withheld

Requirement corner cases
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 40 15 45

   * - Case
     - Test
     - How it is made
   * - A write arriving while its line's copy read is outstanding
     - ``corners``
     - The copy read of one line is delayed by 3,000 cycles; once it is seen,
       a full and a partial write and a read of the line follow. The write must
       be answered after the copy and reach both frames.
   * - Eviction of a remap line whose entry is mid-migration
     - ``corners``
     - The copy of the last line is delayed by 60,000 cycles, and the remap
       cache is swept while the page is written and read.
   * - Epoch wrap with a three-epoch-old far read outstanding
     - ``corners``
     - A far read is delayed by seven epoch periods and its page is promoted.
       The epoch must move three on and stop, the old frame must not be handed
       out, and other hosts keep running.
   * - A quota cut below current occupancy
     - ``corners``
     - A host holds four near pages that no request touches when its cap is
       cut to two, with a reservation of one, and the cold scanner runs. Its
       occupancy must fall to two and no further, and the other host's page
       stays.
   * - A host port flushed while its page migrates
     - ``corners``, ``flush``
     - The owner writes its page during slow copies and is flushed; the
       migration must complete and the data hold.

Design review findings
~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Findings and their tests
   :header-rows: 1
   :widths: 8 20 72

   * - No.
     - Test
     - How it is made
   * - 1
     - ``review``
     - Commit, then sweep the remap cache while the write-back of the page's
       line is delayed 80,000 cycles and the near memory reorders; the page is
       read and no read may reach the old frame
   * - 2
     - ``review``
     - An aggressor misses over the sweep extent at full rate with a class
       share of 128 while the victim writes a line under copy; the held write
       must complete within the bound of the specification
   * - 3
     - ``review``
     - The owner holds every response credit while its page migrates and it
       writes copied lines; another host on the same bank must get 400
       responses within 20,000 cycles
   * - 4
     - ``errors``
     - Write-back error after a commit
   * - 5
     - ``reset``
     - Resets in mid-traffic with every channel busy, and an access in the
       first cycle after reset
   * - 6
     - ``review``, ``random``
     - Writes and reads streaming to a page across its commit; random dense
       traffic during migrations
   * - 7
     - ``review``
     - With an MSHR quota of one, a write parks behind a slow miss, a pin
       fills its line, and the host reads the line back
   * - 8
     - ``isolation``
     - An aggressor misses over 2^20 pages at full rate while seven victims
       read at half rate. The victims' bandwidth, latency and near-channel
       reads, and the class share, are measured.
   * - 11
     - ``throughput``
     - Hits spread over the four banks by the bank hash reach four
       translations per cycle at the AXI ports
   * - 9
     - ``dfq``, ``zipf``
     - Spill and refill of the deferred-free queue. The Zipf run sets the
       epoch long enough for eight epochs to copy its hot set twice
   * - 10
     - ``tiering``
     - Hot pages must be promoted within the first epoch of their traffic
   * - 12
     - ``regs``
     - Table-init of an oversize pool is refused and writes nothing
   * - 13
     - ``flush``
     - Credit stall, fault and interrupt, flush, epochs advancing
   * - 14
     - ``review``
     - ``PIN``, ``UNPIN`` and ``DEMOTE`` pushed while a migration of the page
       runs
   * - R1
     - ``review``, ``random``
     - Three writes and a read of each line back to back with reordering
       memory
   * - R2
     - ``review``
     - A write-back from mid-migration delayed 90,000 cycles, then a commit and
       a second write-back of the same line; the table check must find the
       commit
   * - R3
     - ``review``
     - A copy error with copy writes delayed six epochs, then a pin that may
       reuse the destination; its data must hold
   * - R4
     - ``review``, ``flush``
     - A host returning 2% of its credits while epochs must advance and another
       host's pin completes
   * - S8
     - ``gx_chan_pool_tb``
     - One far channel with memory of 400 to 450 cycles, reads from all eight
       hosts and copies at share 4096. With each host's minimum and maximum at
       20, copies must hold more than the 16 class trackers and at least 56 of
       the 64 shared ones. With each minimum at 28 (the whole pool) copies must
       hold no pool tracker and still complete. In both, every host must reach
       its minimum, no tracker ID may be issued twice while in flight, every
       copy response must match its request and read data, and the copies on
       pool trackers plus every host's larger of use and minimum must never
       exceed 224.
   * - S8, S9
     - ``copy_rate_large``
     - 48 pins from one far channel to near, 16 commands in flight, at shares
       512 and 2048. The rate is taken from the copy reads of that far channel
       between the 16th and the 40th completion, while the engine is full, and
       the cycles per page must lie within 10% of
       ``64 * 4096 / min(CLASS_SHARE, 2048)`` and never more than 2% below it
   * - S9
     - ``migrate_large``, ``migrate_small``
     - The bench follows the lines each copy buffer part holds from the read
       results, copy writes and drops. Every slot copies with open ports (a
       part must take a line in and give one out for 16 cycles in a row, and a
       part must have more than 16 reads and lines at once), then with copy
       writes stalled (a part must fill, then drain to empty), and aborts with
       lines in the buffer (a line must be dropped). A request that finds all
       16 slots held with one draining must wait and then take the drained
       slot, and one that finds all 16 copying must be refused
   * - S11
     - ``share_limiter``
     - Constant shares, cuts, raises and shares toggled every 3 to 700 cycles,
       with acceptance delayed up to 8 cycles; every 4,096-cycle window must
       hold at most its share, or the largest share in force when it holds a
       change, and no transfer may close a window with more transfers than the
       share in force from its issue to its acceptance

Performance tests
~~~~~~~~~~~~~~~~~

Both tests measure at the ports of the block. A class transfer is an AR or AW
with ``qos`` 1, and every other AR or AW is a host access.

``isolation`` makes host 0 the aggressor, with a pool range and one extent of
2^20 pages, eight times the remap cache in table lines. Each of the seven
victims reads at random over eight of its pages at half rate, that is, it sends
a request with probability 0.5 in every cycle in which it holds a credit. The
eight pages are two per bank and two per channel. Four of them are pinned to
near during set-up, and the test pins more until the near pages are even
between the near channels. Every host has weight 1 and the class share is 512,
the default.

The victims are measured alone and then with the aggressor reading at random
over its whole range at full rate, each time over a window that follows 10,000
cycles of warm-up. The window is 20,000 cycles in ``make test``. The
requirement's 200,000 cycles are run by ``make perf`` with
``+window=200000`` (``gx_top_isolation_full_large`` in ``dv/tests/top.list``).
That run took 1,589 s on a loaded machine.

.. list-table:: Isolation checks
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Limit
   * - Reads delivered to each victim in the window, against its demand of 0.5
       per cycle, with and without the aggressor
     - At least 90%
   * - Mean read latency of each victim, from the cycle its request is
       accepted to the cycle of its response
     - At most 15% above the run without the aggressor
   * - Host reads of each victim on each near channel with the aggressor,
       against its demand there (0.125 per cycle)
     - At least 90%
   * - Class transfers in every 4,096-cycle window of every channel and
       direction
     - At most ``CLASS_SHARE``
   * - Table reads on each near channel with the aggressor
     - At least one, so that the aggressor does miss

After the two windows, the share is lowered to 256, which the aggressor's table
reads alone would exceed, and eight spare victim pages are pinned to near with
eight commands in flight, so that copy reads, copy writes and table reads all
meet the limiter. Each share is checked from one whole window after it is
written, because the interface specification does not define the limiter's
history across a change. The test also prints, for each channel, the read
rates of the victims, the aggressor and the table, and the victims' mean
latency with the part of it that precedes the AR.

``throughput`` gives host h the 16 pages of its table line h mod 4, so that
hosts h and h + 4 share bank h mod 4 (the bank hash of design review finding
11). Each host pins pages of that line until each near channel holds one, and
then streams at full rate over one page on each channel, reading even lines
and writing odd ones, so that no two accesses to one line are ever in flight
together. When each bank translates one request per cycle, every channel
carries half an AR and half an AW per cycle, so the channels are never the
limit. After the table lines are warm and 2,000 cycles of streaming, the test
counts the host AR and AW handshakes over 10,000 cycles. Each of the four banks
translates at most one request per cycle, so four per cycle is the most, and
the test requires at least 3.92, which allows a bank queue to run empty in 2% of
the cycles. It also requires that no class transfer appears in the window,
which shows that every request hit.

Arbitration tests
~~~~~~~~~~~~~~~~~

The three tests count AR and AW handshakes of host transfers (``qos`` 0) and find
the host of each from its address, since every page of the test has a known
frame.

``weights`` places the pages of every host on far channel 0, eight pages a host
over four table lines, so that every bank is used and the channel is the only
one in use. The far round trip is cut to 8 cycles, and each host reserves
``HOST_TRACKER_MIN`` trackers in proportion to its weight, so that neither
trackers nor a host's requests in flight past the channel hold it back. The
memory accepts in a random 75% of cycles on the large build and 26% on the
small one, so that the heaviest host needs at most 0.2 requests per cycle. With
the memory accepting every cycle, the hosts of weight 8 fell 4% short of their
write share while the channel was busy in every cycle, held by their own
writes in flight. Each host streams reads over its pages for 3,000
cycles of warm-up and a window of 20,000 cycles, and then writes in the same
way. In each phase the channel's AR (or AW) valid must be high in at least 95%
of cycles, which shows that the channel is the narrow point, and no class or
foreign access may use it. Each host's grants must then be within
2 B + 2 q(h) + 2 grants of q(h) / W of all host grants, where B is
``RATE_BURST`` (16). The rate counter of *Channel sharing* stays within B W of
zero, so over any interval it gives or takes at most 2 B grants against the
weight share, and the weighted deficit round robin adds a partial turn of q(h)
grants at each end of the window. The reference model checks every response.

``alone_then_all`` sets every weight to 1 and cuts the far round trip to 8
cycles, so that the 224 host trackers of a far channel cover two transfers per
cycle and a host's requests in flight past the channel leave room for a queue
at it. Each host streams over eight pages of one far channel, two in each of
its four table lines, taking one page of each line in turn and the 64 lines of
a page in a row, reading even lines and writing odd ones. One host runs alone for
15,000 cycles, which leaves its rate counter at its floor, and then every host
runs for 15,000 cycles. The longest gap between two grants of a host in each
direction, counted from its last grant before the change for the host that ran
alone, must be at most T(h) with ``CLASS_SHARE`` 512 and ``RATE_BURST`` 16
(165 cycles on the large build, 42 on the small one). T(h) holds only for a
host that always has an eligible head, so the channel's AR and AW valid must
each be high in at least 95% of the cycles with every host backlogged. The
test runs once on each far channel, with host 0 and then the last host alone.

``table_backlog`` gives the last host the sweep extent of twice the remap cache
in table lines, with an MSHR quota of 4, and has it read one line of every
table line in turn at full rate, so that every read misses. With the class
share at 512, 48 reads and writes of host 0, 200 cycles apart, each miss on a
table line of its own, and the test sees the victim's table read at the near
channel. The victim's table queue is within its rate, so its table read waits
at most for the class transfer in flight and one turn of each other host, each
one class slot of ``ceil(4096 / CLASS_SHARE)`` cycles. To that come two passes
of the bank at the idle hit path of 12 cycles plus one turn of the other
hosts, a near round trip (46 cycles with jitter), a turn of the other hosts at
the far channel, a far round trip (126 cycles) and the response path of 4
cycles. That is 294 cycles on the large build and 228 on the small one. The
aggressor's table reads must reach 90% of the share on each near channel. The
test also reports how long each victim table read took to reach its near
channel and how many other class reads went first.

Migration tests
~~~~~~~~~~~~~~~

A command keeps its room in the completion queue from when it is taken until
it completes, so at most eight pins run at once. ``slots16`` therefore fills
the other eight slots with promotions. Host 0 has a cap and a budget of 8, and
with ``SAMPLE_LOG2`` 0 and ``POLICY_CTRL.PROMOTE`` set, after an epoch
advance, it reads and writes eight far pages, and every 2,048 cycles it reads
and writes again each of them that has not started copying, because the
hot-page tracker may drop both samples of a page. Eight pins of pages of
the other hosts follow. Reads of line 63 of all 16 pages are delayed by 6,000
cycles in memory, which holds each page in its slot and leaves the copy buffer
free for the other lines, and that line of one pinned page answers with
``SLVERR``. The cover point ``migration.all_slots_busy`` is hit when 16
distinct pages have a class read of their far frame outstanding at once. The
pin with the error must complete ``FAILED`` with a ``COPY`` fault, and the
others ``DONE``.

The test then pins 24 pages of the last host at share 512 and 24 at share
2048, with eight commands kept in flight, and counts the copy reads of their
far frames on each far channel while all eight commands are in flight. By
*Migration* a far channel then copies min(s / 4096, T / R) lines per cycle,
with s the effective share, T the 16 copy trackers plus the 224 host trackers
less every host's ``HOST_TRACKER_MIN`` (none here), and R the far round trip
of 126 cycles. The share is the smaller term, so each far channel must carry at
least 0.125 and 0.5 copy reads per cycle, a page every 512 and 128 cycles,
within one read.

``drain_wait`` fills the slots with nine promotions of host 0 and seven pins,
so that the completion queue keeps room for two more commands. Reads of line
63 of every page are delayed by 20,000 cycles in memory, and that of the first
pin by 4,000 cycles, so no page can commit before its read returns. Once all
16 pages have copy reads under way, AW of the first pin's far channel is held
low, and its owner writes eight lines of another page on that channel and then
line 63 of the pinned page. That line is being copied, so the block must hold
the write, and after the copy the write waits behind the other eight. The first
pin therefore completes ``DONE`` while its slot drains. At that cycle the test
requires that the other 15 pages still wait for their line 63 and that the
held write has not reached memory, and it prints the cycle. It then pins a
page of the same host and keeps AW low for 1,500 more cycles, in which that
pin must neither complete nor copy. After AW is released, the pin must start
copying and complete ``DONE``.

With that pin copying, all 16 slots copy and none drains. A further pin must
then complete ``BUSY``, because 16 migrations are requested and not ended (see
the command checks in *Groix-MTC registers*). ``FREE_NEAR`` must not change
over it, its page must see no copy read, and a later ``UNPIN`` of the page
must complete ``UNKNOWN_PAGE``. No fault may be logged. Every moved page, the
refused one and the page of the eight writes are read back and checked by the
model. A run that never reaches either state fails.

Remap bank write queue
~~~~~~~~~~~~~~~~~~~~~~

The remap bank's unit testbench (``gx_remap_tb`` on a stress configuration
with a write queue of two lines, ``gx_remap_large_tb`` and
``gx_remap_large_macro_tb`` on the large one) checks every translation, event,
visit result and table write-back against its own reference of the table.
These directed cases aim at the write queue, the added RAM address stage and
fills that translate the request waiting on them. Each also requires that its
cover count inside the bank was reached, and the run requires that the queue
filled to its depth at least once.

.. list-table:: Write queue cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What it does
   * - Queued writes ahead of lookups
     - Back-to-back installs, then back-to-back commits, of four pages of one
       line, with reads and writes of that line and of another line of its set
       right behind, so queued lines meet lookups in cycles 6 and 7. The
       committed pages are read back.
   * - Fills of one set
     - More lines than ways of one set miss with table reads answered at once,
       so each fill is granted right after the fill ahead of it.
   * - Commit beside a fill
     - Misses on a set's lines sent at a spread of distances before a commit
       of a page of that set, until a commit and a fill are granted in
       adjacent cycles.
   * - Hits with the queue out of room
     - Hits from every host alone, with a grant in every cycle in which a host
       can be granted, then with installs, aborts and bursts of fills from
       every host until the queue has no room while hosts wait.
   * - Visit beside a read
     - A read of a near page and a visit of its line, in both orders, at
       distances of 0 to 7 cycles, until one writes the access bits in the
       cycle in which the other reads them.
   * - At most one bubble per line
     - Hits from every host while single installs and aborts pass. At most one
       cycle without a grant for each line queued in the window or waiting at
       its start, some grants while a line waits, and an empty queue once the
       hits stop.
   * - Line written beside cycle 6
     - Lookups of a line at distances of 0 to 5 cycles after its table read
       returns, until the RAM writes the filled line while a lookup that read
       the RAM before it is in cycle 6. The line must not be read twice.
   * - Two writes of one way
     - Commits of two pages of one line back to back and reads of both pages
       at every distance up to 11 cycles, until a lookup meets both queued
       writes.
   * - Fill with its request
     - A lone read miss, a lone write miss, and three requests (read, write,
       read) that miss on one line. The first request of each is sent on in
       the cycle after its fill, the others replay in arrival order, the MSHR
       of a lone miss is freed with its fill, and a fill of a failed table read
       translates nothing.
   * - Bank burst floor
     - ``RATE_BURST`` 0 to 3, and the bank's counter limit must be 2 W for 0
       and 1 and B W above.
   * - Fill under a copy (stress only)
     - A page migrates, its table line is pushed out, and the owner writes
       line 9 while the table read is held. The token of line 9 is sent 0 to
       11 cycles before the read returns, until the fill carries the write as
       a held pair, once with the token translated in the cycle before.
   * - Replays pinned (stress only)
     - Six lines of one set and several hosts miss together, and each line
       must be read from memory once.
   * - Fill beside an access (stress only)
     - A read of a near page of the oldest line of a set and the fill of
       another line of the set at a spread of distances, until the fill reads
       the access bits as the read writes one. The line in memory must carry
       the bit once it has left the cache.
   * - Write-back buffer room (stress only)
     - Write-backs are held until the buffer is full, misses must wait, and
       every held line must land in memory.
   * - Misses in a locked set (stress only)
     - Every way of one set is locked by failed write-backs, and six requests
       that miss in the set must complete with errors and log ``TABLE_READ``
       faults.

In every cycle the testbench also checks that a fill with its request is
charged three grants, that one is returned exactly when it installs nothing,
and that the weighted round robin keeps its pointer and turn over a grant in
place of a host held for room. The stress run must see both of the last two.

Before the other cases, one table-init fails the writes of the last 12 lines
of the bank on each near channel. Their responses are held until every other
init write has completed and are then given on both channels in every cycle.
Every failure must be logged as a ``TABLE_WRITE`` fault with host 0 and the
AXI address of its line, or reported as lost, and at least one must be lost.

Line compressor and decompressor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The line codes have a reference model of their own, the package
``gx_comp_model_pkg`` in ``dv/model/gx_comp_model.sv``. It is written from
*Line codes* and *Compressed frames* of the interface guide and keeps no
state, so the top-level reference model can hold the compressed image of
memory through the same functions.

.. list-table:: Line code model
   :header-rows: 1
   :widths: 34 66

   * - Function
     - Result
   * - ``comp_compress(line)``
     - Fit flag, code and slot under the lowest code that fits. A line that
       fits no code gives a clear fit flag, code 0 and a zero slot.
   * - ``comp_decompress(slot)``
     - The line of any slot, for all 16 code values
   * - ``comp_code_fits(line, code)``
     - Whether one code fits the line, regardless of the others
   * - ``comp_used_bits(code)``
     - The slot bits that the code and its fields name
   * - ``comp_frame_channel``, ``comp_beat_address``
     - Far channel of a compressed frame, and byte address of the beat of
       line L
   * - ``comp_line_half``, ``comp_line_beat_offset``
     - Half of the beat (L mod 2) and its byte offset in the frame
   * - ``comp_slot_of_beat``, ``comp_beat_with_slot``,
       ``comp_half_strobes``
     - The slot in a beat, a beat with one slot replaced, and the strobes of
       a copy write of one half

Both unit testbenches check the model along with the unit. Each directed line
carries its code as worked out by hand from the rules, and the model must give
that code and the lowest code that ``comp_code_fits`` finds. The slot of the
worked example is also compared byte for byte with the guide.

.. list-table:: Line code tests
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``gx_comp_encode_tb``
     - The directed lines twice, once back to back with ``out_ready`` high and
       once with stalls and gaps, then 20,000 random lines in four phases with
       ``out_ready`` low in 0, 50, 85 and 20% of the cycles, then a reset with
       lines in flight and 200 lines after it. Every fit flag, code, slot and
       sideband is compared with the model in order. In every cycle
       ``in_ready`` and ``out_valid`` must match a model of the three stages,
       in which a stage takes the line before it when it is empty or when its
       own line moves on. With ``out_ready`` high, every slot must leave three
       cycles after its line was taken. An assertion requires the slot to stay
       unchanged while ``out_ready`` is low. More than half of the random
       lines must fit some code.
   * - ``gx_comp_decode_tb``
     - The place of a line in a frame, its half and the strobes of each half
       from the model, against values worked out by hand for one, two and four
       far channels. 600 random slots of each of the 16 code values in a random
       half of a beat whose other half is random. Each slot is decoded again
       with its unused payload bits cleared, which must give the same line, and
       codes 0 and 5 to 15 must give a zero line. Bases of 0, 1, the largest
       delta, all ones, 2^(w-1) - 1 and 2^(w-1) with deltas at both limits,
       under masks that are clear, set and random, are checked word by word
       against the formula of *Line codes*. Every directed line and 20,000
       random lines that fit some code go through the model's compressor and
       must decode to themselves. 2,000 beats with ``compressed`` clear must
       pass unchanged.

The directed lines cover every code, deltas at their limits and one step past
them (+127 and -128, +32767 and -32768), words that cross 2^31 and 2^63, a
base taken from the first word off the zero base where a later word would have
fitted, words within a delta of the base that must still take the zero base,
lines that lie on the zero base alone, and lines that fit no code. Other lines
fit several codes: a repeat that base-delta codes also fit, and lines that fit
codes 2, 3 and 4, codes 2 and 4, and codes 3 and 4. The random lines are drawn
around a base for each base-delta code, often at a sign or carry boundary,
with some words near zero and now and then a word past a limit or a random
word. The rest are zero, repeated, sparse or random lines.

Each bench prints its cover points as ``cover`` lines before the summary line
and fails when one of them is not hit. They are not listed in `Cover points`_,
which ``make coverage`` checks on its own builds.

.. list-table:: Line code cover points
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Hit by
   * - ``comp_encode.code_zero``, ``comp_encode.code_repeat``,
       ``comp_encode.code_base8_delta1``, ``comp_encode.code_base4_delta1``,
       ``comp_encode.code_base8_delta2``, ``comp_encode.no_fit``
     - A line taken whose model result is that code, or no code
   * - ``comp_encode.repeat_over_base_delta``
     - A repeated nonzero line, which ``BASE8_DELTA1`` also fits
   * - ``comp_encode.fits_codes_234``, ``comp_encode.fits_codes_24``,
       ``comp_encode.fits_codes_34``
     - A line that is not repeated and fits exactly those base-delta codes
   * - ``comp_encode.delta_max``, ``comp_encode.delta_min``
     - A slot out with a delta at its upper or lower limit
   * - ``comp_encode.zero_base_all``, ``comp_encode.zero_base_some``
     - A base-delta slot out with every mask bit set, or some
   * - ``comp_encode.worked_example``
     - The worked example out of the unit
   * - ``comp_encode.three_lines_held``, ``comp_encode.output_stall``
     - Three lines held with a line offered and ``out_ready`` low, and a slot
       held by ``out_ready``
   * - ``comp_encode.reset_in_traffic``
     - A reset with lines in flight
   * - ``comp_decode.code_zero``, ``comp_decode.code_repeat``,
       ``comp_decode.code_base8_delta1``, ``comp_decode.code_base4_delta1``,
       ``comp_decode.code_base8_delta2``, ``comp_decode.code_unused``
     - Random slots of each code done
   * - ``comp_decode.unused_bits_set``
     - A slot with unused payload bits set
   * - ``comp_decode.delta_max``, ``comp_decode.delta_min``
     - A delta at its upper or lower limit with the mask bit clear
   * - ``comp_decode.wrap_up``, ``comp_decode.wrap_down``
     - A word whose base plus delta wraps past the top of the word or below 0
   * - ``comp_decode.round_trip``, ``comp_decode.upper_half``
     - A fitting line decoded to itself, and one in the upper half
   * - ``comp_decode.pass_through``
     - A beat with ``compressed`` clear

Cover points
------------

The testbench counts the cover points below by name and prints them before the
summary line.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Hit by
   * - ``host.partial_write``
     - A write with some strobes clear
   * - ``host.read_behind_write``
     - A read sent while a write of the same host to the line is outstanding
   * - ``host.all_tags_outstanding``
     - A host with 256 requests outstanding
   * - ``host.out_of_credits``
     - A host with requests waiting and no request credit
   * - ``host.no_response_credit``
     - A host with requests outstanding and no response credit given
   * - ``host.drop_tag_busy``, ``host.drop_no_credit``, ``host.drop_flushing``
     - Each kind of dropped request
   * - ``host.flush_with_outstanding``
     - A flush requested with requests outstanding
   * - ``host.credit_stall_fault``
     - A ``CREDIT_STALL`` fault seen in the log
   * - ``response.mem_error``, ``response.addr_error``
     - A response with that status
   * - ``memory.read_ahead_of_write``
     - A read served before an earlier write to its line landed
   * - ``memory.writes_swapped``
     - A write landing before an earlier write to the same line
   * - ``memory.read_error``, ``memory.write_error``
     - An error response from a memory model
   * - ``memory.reads_128_in_flight``
     - 128 reads in flight on one channel
   * - ``reset.in_traffic``
     - Reset asserted with requests outstanding
   * - ``migration.write_during_copy_read``
     - A write sent while its line's copy read is held in memory
   * - ``migration.evicted_mid_migration``
     - A cache sweep finished before the migration completed
   * - ``migration.owner_flushed``
     - A flush started before the migration completed
   * - ``migration.copy_abort``
     - A pin that failed on a copy error
   * - ``epoch.ring_held_by_old_read``
     - The epoch three on from an outstanding read's epoch, with the read
       still outstanding
   * - ``quota.cut_below_occupancy``
     - A ``QUOTA`` accepted with a cap below the occupancy
   * - ``table.read_error``
     - A table read met an error rule
   * - ``fatal.table_write``, ``fatal.list``
     - ``STATUS.FATAL`` set by each cause
   * - ``lists.deferred_free_spill``, ``lists.free_stack_spill``
     - Accesses to the deferred-free and far free-stack regions
   * - ``command.queue_overflow``, ``command.pin_table_full``,
       ``command.completion_out_of_order``
     - The command queue and pin table limits, and a completion overtaking an
       earlier command
   * - ``review.read_behind_delayed_writeback``,
       ``review.held_write_under_aggressor``
     - Design review findings 1 and 2
   * - ``tracker.histogram_exact``
     - Histograms of two epochs matched the model bin by bin
   * - ``migration.all_slots_busy``
     - 16 distinct pages with copy reads outstanding at once
   * - ``migration.request_while_draining``
     - A pin sent while 15 slots copy and one slot drains
   * - ``migration.request_all_slots_copying``
     - A pin that completed ``BUSY`` while 16 slots copied
   * - ``policy.promotion``, ``policy.swap``
     - Every hot page of a host with room promoted, and a hot page swapped in
       at the cap
   * - ``comp_encode.code_zero``, ``comp_encode.code_repeat``,
       ``comp_encode.code_base8_delta1``, ``comp_encode.code_base4_delta1``,
       ``comp_encode.code_base8_delta2``, ``comp_encode.no_fit``
     - The compressor gave a slot of every code, and a line that no code fits
   * - ``comp_encode.fits_codes_24``, ``comp_encode.fits_codes_34``,
       ``comp_encode.fits_codes_234``, ``comp_encode.repeat_over_base_delta``
     - Lines that fit several codes, each stored with the lowest
   * - ``comp_encode.zero_base_all``, ``comp_encode.zero_base_some``,
       ``comp_encode.delta_max``, ``comp_encode.delta_min``
     - The zero base for every word and for some, and deltas at their limits
   * - ``comp_encode.output_stall``, ``comp_encode.three_lines_held``,
       ``comp_encode.reset_in_traffic``, ``comp_encode.worked_example``
     - A stalled output with three lines held, a reset with lines in flight,
       and the example of *Line codes* byte for byte
   * - ``comp_decode.code_zero``, ``comp_decode.code_repeat``,
       ``comp_decode.code_base8_delta1``, ``comp_decode.code_base4_delta1``,
       ``comp_decode.code_base8_delta2``, ``comp_decode.code_unused``
     - The decompressor read a slot of every code, and of an unused code
   * - ``comp_decode.unused_bits_set``, ``comp_decode.upper_half``,
       ``comp_decode.pass_through``, ``comp_decode.round_trip``
     - Unused payload bits set, the upper half of a beat, a beat passed
       through, and a line decoded back from the compressor's slot
   * - ``comp_decode.delta_max``, ``comp_decode.delta_min``,
       ``comp_decode.wrap_up``, ``comp_decode.wrap_down``
     - Deltas at their limits, and sums that wrap at the word width

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/*.sv`` on
Verilator (``--coverage-line``) with the testbenches, seeds and plusargs of
``make test``. The testbench files are not counted. CI runs it on every change
(see `Coverage in CI`_).

Instrumenting a top is the costly part, so you choose the builds in
``dv/coverage_builds.tsv``, each with its tests and its reason. The small top
runs all its tests, because it holds every unit of the design at about half
the compile time of the large top. The large top runs three tests, and a few
unit benches add the corners that top-level traffic rarely reaches. The tests
of other builds are left out, and ``make coverage COVERAGE_ALL=1`` runs every
test of ``dv/tests.list`` instead.

.. list-table:: Instrumented builds
   :header-rows: 1
   :widths: 30 30 40

   * - File list (top)
     - Tests
     - Reason
   * - ``dv/tb/top_small.f`` (``tb``)
     - every ``gx_top_*_small``
     - Every unit, two hosts and one channel of each tier
   * - ``dv/top.f`` (``tb``)
     - ``gx_top_tags_large``, ``gx_top_slots16_large``,
       ``gx_top_random_init_large``
     - ``host.all_tags_outstanding``, which the small build misses (see
       *256 tags outstanding, small build* in ``doc/known_issues.rst``), the
       16 slots at eight hosts, and two branches of the epoch manager and the
       share limiter that only the random start reaches
   * - ``dv/tb/loopback.f`` (``tb``)
     - ``gx_tb_mem_model``
     - ``memory.read_ahead_of_write`` and ``memory.writes_swapped``, which only
       the memory model's self-test hits
   * - ``dv/macros/gx_ram_1p_tb.f``, ``dv/macros/gx_ram_1r1w_tb.f``
     - all
     - The macro wrappers of the RAMs, which no top-level test compiles
   * - ``dv/unit/remap/gx_remap_tb.f``, ``dv/unit/control/gx_control_tb.f``,
       ``dv/unit/epoch/tb_epoch.f`` (``tb_epoch``)
     - all
     - Table operations, register and command corners, and epoch ring
       limits, 31 points that no top-level test hits

Each file list and top is built once and its tests share that build. Builds are
compiled at ``-O1``, and a file that holds a function of over 20,000 lines at
``-O0``. Builds and tests run in one make pool of ``JOBS`` jobs, each test as
soon as its build is done and the longest first by ``dv/coverage_times.tsv``. A
test that is too long for the instrumented model gets shorter plusargs in
``dv/coverage_sizes.tsv``, with the reason, and its cover points must still be
hit at that size. ``verilator_coverage`` merges the data of all tests with the
instance names dropped, so that every instance of a line adds to the same
point.

The target passes when all of the following hold:

- At least 90% of the lines and 90% of the branches are hit, less the
  exclusions of ``dv/coverage_waivers.tsv``.
- Every test passes under coverage and writes its data. A test marked as a
  known issue in ``dv/tests.list`` may fail its own checks, but it must run to
  its end, and its data is merged. A test that times out or stops early fails.
- Every cover point of *Cover points* is hit by some test. The list is read
  from this document, so a point added to the table is checked at once. A
  ``cover`` line of a test log that cannot be parsed fails the report.
- Every table (builds, sizes, waivers) parses, with a reason on every line.

Every exclusion names its lines by a pattern and gives its reason in
``dv/coverage_waivers.tsv``. A pattern that selects no line fails the report,
so a waiver cannot outlive its code. Checker logic under ``ifndef SYNTHESIS``
is excluded as a whole. ``COVERAGE_KNOWN=dv/coverage_known.tsv`` lets listed
cover points miss and listed tests fail their checks, each with its reason. A
listed point that is hit, or a listed test that passes, fails the report.

The report is written to ``build/coverage/summary.txt``, one line per file
with the worst first, the annotated sources to ``build/coverage/annotated/``,
and the wall and CPU seconds of every build and test to
``build/coverage/times.txt``.

.. list-table:: Coverage results (``make coverage``)
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Measured
   * - Lines of ``rtl/*.sv``
     - 98.8% (1,336 of 1,352)
   * - Branches of ``rtl/*.sv``
     - 98.0% (1,578 of 1,610)
   * - Cover points hit
     - 72 of 72
   * - Tests run, on 10 instrumented builds
     - 39 of 101; the two listed known issues among them
       (``gx_top_slots16_large``, ``gx_top_alone_then_all_small``) fail their
       figure checks as they do on the simulator, and every other test passes
   * - CPU seconds (verilate, compile, run)
     - 1,822 (96, 713, 1,013)
   * - Wall time in ``bash .ci/run``, ``JOBS=4`` beside the other steps
     - 999 s

Coverage in CI
~~~~~~~~~~~~~~

``.ci/run`` starts ``make coverage`` in the background after ``make elab``,
on half the cores, beside ``make test``, ``make mutants`` and ``make formal``,
and waits for it at the end. CI fails when a figure is below its target, a
cover point is missed, a test fails or stops early, a report is missing or a
line cannot be parsed. CI passes ``dv/coverage_known.tsv``, which now lists
no test and no cover point.

The APB requester of the testbench keeps ``psel`` high from one transfer to a
waiting one, and returns the bus to idle only when no request waits. It used
to drive the bus idle and start the next transfer in the same time step, with
two nonblocking assignments to ``psel``. Verilator 5.052 did not keep their
order, so ``psel`` stayed low, and the first read of the occupancy sampler of
``tiering`` (register ``0200``) timed out in each of the five rounds of the
small build. The CSR unit's ``pready`` was correct throughout.

In the CI run of this version the coverage step took 1,709 s beside the other
steps, and the whole of ``bash .ci/run`` took 30 minutes on 8 cores. The
small top alone reaches 97.2% of lines and 95.4% of branches.

Mutants
-------

The deliberate test bugs of ``dv/mutants/mutants.tsv`` check that the unit
tests notice a changed line. ``dv/mutants/README.rst`` describes the draw,
the runner and the results. The table holds 50 rows over twelve units, 25 of
them in control logic. Rows M33 to M42 were drawn for the hot-page tracker,
the cold scanner and the policy engine once their unit tests passed, and each
was run against its unit test:

.. list-table:: Mutants of the tiering units
   :header-rows: 1
   :widths: 8 34 12 12 34

   * - Row
     - Line
     - Class
     - Test
     - Result
   * - M33
     - ``rtl/gx_hot_table.sv``, lowest free entry
     - data
     - ``tracker_large``
     - killed
   * - M34
     - ``rtl/gx_hot_table.sv``, key compare of the sort
     - control
     - ``tracker_large``
     - survived, see *Known issues*
   * - M35
     - ``rtl/gx_hot_tracker.sv``, histogram bin of an estimate
     - control
     - ``tracker_large``
     - killed
   * - M36
     - ``rtl/gx_hot_table.sv``, estimate readout
     - data
     - ``tracker_large``
     - killed
   * - M37
     - ``rtl/gx_cold_lists.sv``, host of an update
     - control
     - ``scanner_large``
     - killed
   * - M38
     - ``rtl/gx_cold_lists.sv``, pages not yet listed
     - data
     - ``scanner_large``
     - killed
   * - M40
     - ``rtl/gx_policy.sv``, status of a finished move
     - control
     - ``gx_control_tb``
     - killed
   * - M41
     - ``rtl/gx_policy.sv``, reason of a command's move
     - data
     - ``gx_control_tb``
     - killed
   * - M42
     - ``rtl/gx_policy_quota.sv``, shortfall sum
     - data
     - ``gx_control_tb``
     - killed
   * - M43
     - ``rtl/gx_policy_command.sv``, range compare of a command's page
     - control
     - ``gx_control_tb``
     - killed

Rows M44 to M53 were drawn for the line compressor and decompressor (unit
``comp``) and for the channel sub-queue storage (unit ``subq``), and each was
run against its test:

.. list-table:: Mutants of the compressor and the sub-queue storage
   :header-rows: 1
   :widths: 8 34 12 12 34

   * - Row
     - Line
     - Class
     - Test
     - Result
   * - M44
     - ``rtl/gx_comp_encode.sv``, reset value of the first stage's valid
     - control
     - ``gx_comp_encode_tb``
     - killed
   * - M45
     - ``rtl/gx_comp_encode.sv``, load of the third stage
     - control
     - ``gx_comp_encode_tb``
     - killed
   * - M46
     - ``rtl/gx_comp_decode.sv``, selection of code BASE8_DELTA2
     - control
     - ``gx_comp_decode_tb``
     - killed
   * - M47
     - ``rtl/gx_comp_decode.sv``, selection of an uncompressed beat
     - data
     - ``gx_comp_decode_tb``
     - killed
   * - M48
     - ``rtl/gx_comp_encode_delta.sv``, sign-extension check of a delta
     - data
     - ``gx_comp_encode_tb``
     - killed
   * - M49
     - ``rtl/gx_comp_encode_delta.sv``, base from the first word outside the zero base
     - data
     - ``gx_comp_encode_tb``
     - killed
   * - M50
     - ``rtl/gx_chan_subq.sv``, place that waits for a body fetch
     - control
     - ``gx_chan_tb``
     - killed
   * - M51
     - ``rtl/gx_chan_subq_bank.sv``, store address of the pushing host
     - control
     - ``gx_chan_tb``
     - killed
   * - M52
     - ``rtl/gx_chan_subq_bank.sv``, sub-queue of the write stage
     - data
     - ``gx_chan_tb``
     - killed
   * - M53
     - ``rtl/gx_chan_subq_bank.sv``, sub-queue of the read stage
     - data
     - ``gx_chan_tb``
     - killed

The benches' own checks catch every one of these rows. The compressor and
decompressor benches report outputs that differ from their models, and the
channel bench stops on its watchdog. The assertions of
``rtl/gx_comp_encode_delta.sv``, ``rtl/gx_chan_subq.sv`` and
``rtl/gx_chan_subq_bank.sv`` fail first for M44, M48 and M50 to M53.

M17 (``rtl/gx_chan_pool.sv``) is caught by ``gx_chan_directed_tb``. Its
pool test lets a read and a write of two hosts without reservations meet at
the tracker pool when it has room for one more tracker, with the rest reserved
for a third host, and checks every cycle that the trackers held and reserved
never exceed the pool. The write follows the read by every offset from -8 to
8 cycles, so the two reach the pool in the same cycle whatever the depth of
their issue paths, and the test fails if they never do. M15 is caught by the
same testbench, where a read and a write of one host meet in the same way
while that host has one reserved tracker left and the pool has none beyond
the reservations.

The same testbench holds a read completion that took the bypass from its R
beat: it closes the egress in the first cycle the completion is offered,
keeps it closed for one, two and six cycles, and checks that the completion
waits unchanged and is delivered once with the data of the memory model.

Gate-level checks
-----------------

The layout build (``gx_top_layout``, ``GX_CFG_LAYOUT``: two hosts, one near
and one far channel, reduced tables) is the build that is taken through
layout, and its netlists are checked against the RTL. ``make gate-synth``
synthesizes ``syn/gx_top_layout.f`` with the RAM macros, at the slow corner
and with the constraints of ``syn/gx_top.sdc``. The same run writes the
inner stages of synthesis that guide the equivalence proof. The checks run
outside CI, because the netlist takes about 6 minutes to build and the proof
needs over 13 GB of memory.

.. list-table:: Gate-level checks of the layout build
   :header-rows: 1
   :widths: 18 20 62

   * - Check
     - Make target
     - What passes
   * - Top-level test on the RTL
     - ``make test`` (``gx_top_main_layout``)
     - The ``main`` test on ``dv/tb/top_layout.f``, with the flop models of
       the RAMs, passes as every test does.
   * - Top-level test on the netlist
     - ``make gate-sim``
     - ``main`` (``GATE_TEST``) runs first on the RTL and then on the
       synthesized netlist, under one name and so with one seed. The netlist
       run uses the kit's cell models without timing and the macro models of
       ``dv/macros``. It passes when both runs pass and the testbench prints
       the same lines in both, with the same cycle numbers.
   * - Reset from unknown state
     - ``make gate-reset``
     - ``gx_reset_x_tb`` starts the netlist with every register unknown (four
       states, no random start), holds reset for 16 cycles, and then checks
       at each falling clock edge for 800 cycles that every control output is
       0 or 1. These are ``host_req_credit``, ``host_rsp_valid``,
       ``flush_done``, the valid and ready outputs of every AXI channel,
       ``pready``, ``pslverr`` and ``irq``. The host ports and the memories
       are idle and accept everything, and register 0 is read every 64
       cycles. Each output that is unknown is named with the first cycle it
       was seen.
   * - Equivalence of the synthesized netlist
     - ``make equiv-synth``
     - The equivalence checker exits with 0 (see ``tools/README.rst``).
   * - Equivalence of the routed netlist
     - ``make equiv-routed``
     - The netlist that ``make pnr`` copies to ``build/pnr/final``, or the
       one named by ``ROUTED_NETLIST``, is equal to the synthesized netlist
       that the router started from, register by register. That netlist must
       be the one of ``make equiv-synth``, byte for byte, so the two proofs
       together cover the RTL. Fill, decap and tap cells are dropped where
       the netlist holds them, as they carry no logic.

``gate-sim`` and ``gate-reset`` run on another netlist of the layout build
when it is given as ``GATE_NETLIST``, with ``GATE_DIR`` for their outputs.

``main`` was chosen because it runs both hosts, both tiers, pins with their
migrations, a demotion into a reclaimed frame, firewall errors and the
register and command interface. ``random`` and ``tiering`` fail on the layout
build for their sizes alone: ``random`` expects 64 pin entries where the
layout build has 8, and ``tiering`` expects the candidate tables of the small
build. The layout build has two extents a host, so the accesses of ``main`` to
extents 2 and 3 become firewall errors there, in the model as in the block.

The netlist run compiles the testbench from ``dv/tb/gate_layout.f``. It leaves
out the ``zipf`` and ``isolation`` tests, which read signals inside the block
that a netlist does not keep. In their place, ``dv/tb/gx_tb_netlist_tests.sv``
fails when either is selected. This drops the offer tally and thresholds of
the policy engine in ``zipf`` and the bank and channel arbiter probes of
``isolation``. No other test reads inside the block, so every check of
``main`` runs on the netlist.

.. list-table:: Results of the gate-level checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - ``gx_top_main_layout`` on the RTL
     - pass, 48,538 checks (74 s)
   * - ``make gate-sim``, commit 4d20f1a
     - pass on the synthesized netlist of commit 4d20f1a (500,189 cells, the
       netlist that ``make pnr`` laid out, byte for byte), 48,538 checks in
       164 s, and the same 51 lines as the RTL run
   * - ``make gate-sim GATE_TEST=reclaim``, commit 4d20f1a
     - pass on the same netlist, and the same 468 lines as the RTL run, so
       the layout netlist spills and returns freed frames as the RTL does
   * - ``make gate-reset``, commit 4d20f1a
     - pass on the same netlist. All 19 control outputs are unknown before
       reset and none is unknown in the 800 cycles after it
   * - ``make equiv-synth``, commit 4d20f1a
     - equivalent, 189 s on four threads
   * - ``make equiv-routed``, commit 4d20f1a
     - equivalent, register by register, against the synthesized netlist
       (9 s on four threads)
   * - ``make gate-sim``, release 1.1
     - pass on the synthesized netlist of release 1.1 (461,857 cells, the
       netlist that ``make pnr`` laid out, byte for byte), 48,538 checks in
       214 s, and the same 51 lines as the RTL run
   * - ``make gate-reset``, release 1.1
     - pass on the same netlist. All 19 control outputs are unknown before
       reset and none is unknown in the 800 cycles after it
   * - ``make equiv-synth``, release 1.1
     - equivalent, 530 s on two threads
   * - ``make equiv-routed``, release 1.1
     - equivalent, register by register, against the synthesized netlist of
       the release (76 s on two threads), on branch ``release-1.1-signoff``,
       which holds the release's RTL. The router had removed 497 of the
       netlist's registers, and the proof found every output alike without
       them. Three earlier runs compared the routed netlist with the RTL
       directly, guided by the stages of synthesis, and gave no answer: on
       two threads beside CI (3,712 s, no relation found between the
       registers), on four threads until the release was tagged, and on four
       threads beside seven simulations, stopped after 3,100 s
   * - ``make gate-sim``, earlier runs
     - pass on the netlist of the later RTL of the second layout (439,462 cells), 48,538
       checks in 1,349 s on a loaded machine, and the same 51 lines as the
       RTL run. On the earlier RTL the synthesized netlist passed in 454 to
       763 s, and, given as ``GATE_NETLIST``, the netlist synthesized under
       the constraints of the layout flow (364 s), the routed netlist of the
       first ``make pnr`` (916 s) and that of an earlier trial run of the flow
       (504 s) passed in the same way.
   * - ``make gate-reset``, earlier runs
     - pass on the netlist of the later RTL of the second layout and on the four netlists of
       the earlier RTL. All 19 control outputs are unknown before reset and
       none is unknown in the 800 cycles after it, so no control register
       without reset was found.
   * - ``make equiv-synth``, earlier runs
     - equivalent on the earlier RTL, 996 to 1,347 s on two threads, peak
       13.2 GB. Not run on the later RTL of the second layout.
   * - ``make equiv-routed``, earlier runs
     - equivalent for the routed netlist of the first ``make pnr`` on the
       earlier RTL (521,203 cells, the flow had already left out the fill
       and tap cells), 676 s on two threads, peak 13.2 GB. The stages came
       from a synthesis run under the constraints of the layout flow, which
       wrote the same netlist as ``make pnr``. The routed netlist of an
       earlier trial run of the flow was proved too (1,068 s), and so was a
       placed netlist of that run, written with its 29,384 tap cells, which
       were dropped (1,203 s). The routed netlist of the second ``make pnr``
       on the later RTL of the second layout (515,076 cells) is equivalent too, 709 s on two
       threads, peak 9.7 GB, with the stages of ``make gate-synth``, whose
       netlist is the one that ``make pnr`` synthesized, byte for byte.

The direct proof of a routed netlist against the RTL needs about 13 GB and
the stages of synthesis as hints. It gave no answer five times in all, twice
on the earlier RTL for lack of memory and three times on release 1.1, where
the registers that the router removed are a likely cause. ``make
equiv-routed`` therefore proves the routed netlist against the synthesized
one, where the registers pair by name.

Status
------

The table gives the last run of every test on the simulator, with the seed that
the test runner derives from the test name. The loopback and memory model
self-tests also pass on Verilator, on both builds.

.. list-table:: Results
   :header-rows: 1
   :widths: 18 12 12 58

   * - Test
     - Large
     - Small
     - Open failures
   * - ``loopback``, ``mem_model``
     - pass
     - pass
     -
   * - ``regs``, ``reset``, ``main``, ``random``, ``flush``, ``errors``,
       ``review``, ``commands``, ``dfq``, ``init_state``
     - pass
     - pass
     -
   * - ``latency``
     - pass
     - pass
     - Worst hit path 11 cycles, worst response path 4 cycles
   * - ``main``, ``random`` on ``gx_top_odd``
     - n/a
     - n/a
     - Both pass on the test configuration of ``dv/tb/top_odd.f``
   * - ``corners``
     - pass
     - pass
     -
   * - ``flush_tags``
     - pass
     - pass
     - The first reuse leaves 6 cycles after ``flush_done`` when the port is
       released at once. Every reuse is answered once, and no ``TAG_BUSY``
       fault is logged
   * - ``sketch``
     - pass
     - pass
     - 836 sampled accesses on the large build and 1,026 on the small one,
       with 91 and 125 replacements among equal estimates. The rule that
       raises every counter would have kept 6 and 11 other candidates
   * - ``tiering``
     - pass
     - pass
     - The phases of exact counts pass on both builds with no sample dropped.
       The small build also passes with seeds 101 and 303, the large build
       with seeds 11 and 29
   * - ``isolation``
     - fail
     - not run
     - Victims' mean read latency rises 7.5 to 17.2% over the 20,000 cycles
       of the test (target 15%, victims 1, 3 and 7 over) and every victim
       gets 94.9% of its demand or more. Over the 200,000 cycles of
       ``make perf`` (``gx_top_isolation_full_large``) it rises 10.4 to
       12.9%, every victim gets 96.7 to 97.3% of its demand, and the bank
       wait is 15.4 to 17.8 cycles against 6.7 to 7.7 without the aggressor
   * - ``throughput``
     - pass
     - not run
     - 4.00 translations per cycle, 1.00 on each bank
   * - ``zipf``
     - pass
     - not run in ``make test``
     - 88.6% of reads served from near after eight epochs at the reduced
       size, target 85%
   * - ``share_change``
     - pass
     - pass
     - At share 128 each far channel carried 187 and 188 copy reads in 6,003
       cycles, which the share allows
   * - ``tags``, ``weights``, ``table_backlog``
     - pass
     - pass
     - Every host reaches 256 outstanding tags with any mix. The weight-8
       hosts get their share of writes to within the tolerance of 50 grants
   * - ``alone_then_all``
     - pass
     - fail
     - 86.4% of cycles with AR and AW valid on the small build, against 95%
   * - ``slots16``
     - fail
     - pass
     - Copy rate against the class share on the large build, see the known
       issues
   * - ``drain_wait``
     - pass
     - pass
     - The drain was reached at cycle 9,823 on the large build and 9,908 on
       the small one. The pin sent during it started copying 24 cycles after
       the held write was issued, 102 cycles before that write was answered
   * - ``wb_fail``, ``tracker_min``, ``fault_lost``
     - pass
     - pass
     - None. Each failed on the design before its repair
   * - ``reclaim``
     - not run
     - pass
     - None. It also passes on the layout build, where it failed before the
       repair of the list sizes
   * - ``hot_lines``
     - pass
     - pass
     - Also passes with seeds 7 and 8 on both builds, with eight rounds of
       400 requests (seeds 21 to 26 on the small build, seed 32 on the large
       build), with two pages of one line a host in eight rounds of 400
       (seeds 41 to 43, small build), with two pages of two lines in six
       rounds of 300 (seed 31, large build), and with one line a host, where
       no page can move (seed 51 on the small build, 52 on the large build).
       At the default size a run moves 26 to 48 pages, flushes a host 0 to 3
       times and sends 57 to 231 requests in the cycle of the response of
       their tag, and the longer runs move 75 to 151 pages. The last host's
       table line is read 6 to 26 times a run, the other hosts' lines 1 to 6
       times. No failure of the design was found

The pass and fail entries of the table are those of ``make test`` run by
``bash .ci/run`` on this version. The figures in the last column come from the
runs of each test where it was last changed, except where the table says
otherwise.

The Zipf target is also measured at full size with ``make perf``. The
settings, the figures of each run and the split of the loss are in
*Microarchitecture*, *Zipf reads at full size*.

``init_state`` on both builds and ``reset`` on the large build also pass from a
random initial state of the block, run by hand with the simulator's
random-state option, which the test runner does not pass yet.
