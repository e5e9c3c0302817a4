Known issues
============

This list holds every failing test, missed target and feature not yet built,
with its reason. Work may land with entries here, but a release has none of
data corruption or hang.

.. list-table:: Known issues
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - Victim latency under an aggressor
     - Missed target in the short test
     - Over the 200,000 cycles after warm-up that the target names
       (``make perf``, ``gx_top_isolation_full_large``) every victim's mean
       read latency is 10.4 to 12.9% above its run without the aggressor
       (106.3 to 107.9 cycles without it, 117.9 to 120.8 with it), and every
       victim gets 96.7 to 97.3% of its demand (99.4 to 99.7% without it), so
       the target is met. This run was made on the RTL of commit 4d20f1a
       (111 s) and gave the same figures as the runs on release 1.1 and
       before its last two changes, the sub-queue RAMs and a request's wait
       for a draining slot. The aggressor
       is delivered
       0.155 reads a cycle. Per stage, with the aggressor against without it:
       request to bank grant 15.4 to 17.8 against 6.7 to 7.7 cycles, bank
       grant to translated queue 5.0 in both, translated queue to AR 8.3 to
       9.3 against 5.6 to 6.5, AR to R 84.4 to 84.6 against 84.1 to 84.3, and
       R to response 4.8 in both. Release 1.0 gave 10.7 to 11.6% over the
       same run.
       The CI length of the test, ``gx_top_isolation_large`` (20,000 cycles),
       fails with its listed seed on the design with sub-queues of 14 entries:
       victims 1, 3 and 7 see 15.1%, 17.2% and 15.8% more read latency than
       without the aggressor (127.2 against 110.5, 126.1 against 107.6 and
       126.6 against 109.3 cycles), and the other victims 7.5 to 15.0%, with
       94.9 to 98.3% of their demand. With 8 entries the same test gave 8.7
       to 15.0%, one victim just over. The deeper sub-queues raised every
       victim's wait for a bank grant from 16.3 to 21.3 cycles to 19.6 to
       24.1, for a reason not found. Over 20,000 cycles one victim's mean
       also moves by several points with the seed and with small changes of
       timing (6.6 to 18.3% in an earlier trial with 12 entries, which passed
       with seed 12345). The bank wait
       is the largest term. It is mostly victims queueing behind each other in
       the cycles left after the aggressor's grants within its rate (its
       lookup and its fill with the request, two per miss). The test stays in
       ``dv/tests.list`` marked as a known issue.
   * - Compressed far pages
     - Feature not yet built
     - Inline compression of demoted far pages, the first item of the later
       work, is specified but not in the RTL. The specification is the
       section *Compressed far pages* of the interface specification, with
       its registers in the section *Compressed far pages* of *Groix-MTC
       registers*, and the review findings on it are rows 20 to 24 and S1
       to S10 in the section *Compressed far pages* of the design review. Its
       migration, write-hold, commit and reclamation rules are model-checked
       ahead of the RTL (``make model``, the compressed runs of the migration
       model), and the guide *Protocol models* lists the decisions those runs
       fixed, including the rules that rows S1, S2, S3, S5 and S10 changed.
       The model holds one host, so the far reservation rule itself is not
       checked. It lets the reservations of other hosts refuse a restart
       whenever no far frame is free, and it does not check the counts of
       free, coming and reserved frames of several hosts, the order in which
       several claims are served, or the engine's choice of a destination
       for an expansion. An expansion in the model holds its slot while it
       waits for a claimed far frame. The restart's abort is checked in the
       progress run of compressing demotions only, which has no data values,
       because the safety run does not finish in five minutes with it.
       Of the RTL, the line compressor (``gx_comp_encode``) and the
       decompressor (``gx_comp_decode``) are built and tested alone against
       the reference model of the line codes (``gx_comp_encode_tb``,
       ``gx_comp_decode_tb``, *Line compressor and decompressor* in the
       microarchitecture), but no build connects them, so no shipped build
       compresses a page, and ``make lint`` does not check them.
       The registers of the feature are unmapped in this release, and its
       top-level directed tests are planned, not written. When the registers are
       built, the unmapped accesses of ``gx_top_regs_*`` at 0x0024 and at
       host configuration offset 0x20 must move to addresses that stay free.
   * - Zipf target at full size
     - Missed target, failing tests
     - The full-size Zipf tests of ``make perf`` check the 85% target, and
       those that miss it are marked as known issues in
       ``dv/tests/top.list``. One host of
       65,536 pages on the large build is at the edge of the target: 85.5%
       with its listed seed (``gx_top_zipf_full_one_large``, which passes),
       and 86.0% with ``SEED=11``. Two hosts on the small build get 73.9% with
       epochs of 2^18 cycles (``gx_top_zipf_full_small``) and 81.4% with 2^19
       (``gx_top_zipf_full_small_epoch19``). The eight-host full size
       (``gx_top_zipf_full_large``, epochs of 2^21 cycles, 118 minutes)
       passed with 85.3% before the copy buffer gained its second output
       stage, also at the edge, and has not been run since. The reduced test
       ``gx_top_zipf_large`` passes with 88.1%. The small build's single near
       channel takes every copy write, so the second output stage does not
       help it, and two attempts at its copy supply (the copy buffer sized to
       the share, then the second output stage) leave it short of the
       target.
       Almost every far read is of a page that was never promoted, and the
       largest part of that loss is the count of pages moved, which copy
       supply sets. *Microarchitecture*, *Zipf reads at full size* gives the
       read classes, the split of the loss and the RTL changes that would
       reduce it.
   * - Copy rate
     - Observation
     - In ``gx_top_commands_large``, 64 pins with eight commands queued took
       about 70,000 cycles, about 1,100 cycles a page. No target binds this
       figure directly, but the Zipf target needs faster copies.
   * - Port timing of the layout build
     - Limitation
     - ``make pnr`` meets setup and hold at WC and BC (README, *Layout*).
       The port delays count from the clock arrival at one register of the
       block (``u_top.u_csr.init_start``), which stands for the registers
       on the other side of every port. The clock tree step of the run on
       commit 4d20f1a reported latencies of 507 ps to 789 ps over the
       registers and macros, so a register elsewhere in the tree would move
       the slack of every port path by up to 283 ps. The real figure depends
       on the tree of the block at the other end of each port, which is not
       known.
   * - Clock of the large build
     - Limitation
     - ``make synth`` meets the 2.5 ns clock at the slow corner with 14 ps to
       spare by the synthesis estimate of the layout on the RTL of commit
       4d20f1a, with 43 ps on the RTL of release 1.1 and with 86 ps on that
       of release 1.0. The estimate report lists up to four latest paths of
       each kind, and on commit 4d20f1a those with the least slack are
       these: within the address-stage operation register of a bank's lookup
       (14.5 ps), from the read index of the hot tracker to its candidate
       data (17.2 ps), from the count of host 2's ingress queue to the page
       stage of its decoder (21.7 ps), from the epoch manager's fault register
       to the completion information of a channel's tracker (25.6 ps, a path
       between registers that synthesis merged), and from the APB address to
       the read data register (80.6 ps). Under ideal clocks and without the
       buffers that placement adds, 132,136 endpoints miss and the worst by
       3,391 ps, on nets that drive many pins. A run of an earlier state, before the remap store
       could write a registered line change to its RAMs at once and before
       the walker offered table reads by host, missed by 78 ps on a path from
       the migration operation register of a bank queue into an MSHR payload,
       so the estimate moves by more than 100 ps between close versions. The
       large build is not placed or routed, and its hold is not timed.
   * - Per-tag host port in layout
     - Limitation
     - The layout build keeps the free-list host port, so the host port with
       a row per tag of the large and small builds is timed only by
       ``make synth``.
   * - Size of the large build
     - Observation
     - 2.70 million cells, 0.56 million registers and 695,000 um2, of which
       335,000 um2 are 968 macros, by ``make synth`` on the RTL of commit
       4d20f1a (2.69 million cells on release 1.1 and 2.75 million on
       release 1.0). The translated sub-queues hold 244,570 cells and 34,176
       registers, their bodies in 64 register-file macros (502,163 cells and
       133,440 registers with the bodies in flops, on an earlier RTL). The
       remap banks with their walkers make 37.8% of the cells, the channels
       33.1% and the hot tracker 9.6%. The eight host
       egresses make 6.6% of the cells and 7.1% of the area outside the
       macros. The rough count that synthesis prints while it runs puts 48%
       of the gates in the read of the egress response queue, but it counts
       each of the 256 constant-index reads of the head select as a read of
       its own, and does not hold for the netlist. *Implementation*,
       *Synthesis by unit* gives
       every unit and the arrays that stay in flops.
   * - Gaps of the formal proofs
     - Limitation
     - The read after a commit (migration engine) is proved unbounded by
       k-induction at the proof size for one migration with no copy error or abort, while the
       bank holds one token and each channel one copy access at a time. The host
       ports are proved unbounded to give no extra or wrong response with four
       tags in use, and a response within 15 cycles with two tags in use while
       the bank queue, the memory and the host each wait at most 2 cycles. The
       response bound with more tags in use or longer waits is not proved. The
       grant bound of the channel arbiter is proved with two hosts, weights
       below 4, and ``RATE_BURST`` and ``RATE_WINDOW`` below 4 at share 0 and
       below 2 at shares 512 and 2048. The frame-reuse proof never spills the
       deferred-free queue or a stack to near memory at its size (a stack of
       4 and a queue of 2 entries, which the configuration check refuses for
       a build). The tracker pool, with its lending of reserved trackers, is
       not part of any proof. Yosys's
       ``opt_dff -sat`` crashed now and then on the host-port harness before
       the word-level pass was run ahead of it, and a return of that crash
       fails ``make formal``. The guide *Formal proofs* has the details.
   * - Run time of ``make formal`` in CI
     - Observation
     - The set needs about 1,800 s of processor time (1,797 s in a run of
       ``make formal JOBS=2``, which took 31 minutes at a load of 16 to 50 on
       8 cores). In the CI run of release 1.0 it ran beside ``make test``,
       ``make mutants`` and ``make coverage`` and passed about 25 minutes
       after its start, and the whole of ``bash .ci/run`` took 30 minutes.
       Under a load of about 33 on 8 cores it once took 51 minutes. The guide
       *Formal proofs* has the figures of each task.
   * - Grant bound of the bank arbiters
     - Limitation, not in CI
     - The bound of *Channel sharing* for the bank arbiters is proved
       unbounded with two hosts, weights, ``RATE_BURST`` and ``RATE_WINDOW``
       below 3, and two fixed settings with 3. With all three free below 4
       the proof did not finish in 42 minutes. The bound is not shown to be
       tight, and it does not cover a wait with a relock in it, because the
       proof does not model how often the write-back buffer offers relocks.
       ``make formal-bank`` runs the proof, and CI does not. Its four tasks
       need 352 s of processor time, which at the rate the proofs get in CI
       would make ``bash .ci/run`` about 5 minutes longer. Before its credit
       limit took in the spare sub-queue place of the bank, the harness
       admitted no trace after reset and its proofs passed without checking
       anything. ``bank-cover`` failed then, and passes again now.
   * - Line and branch coverage
     - Limitation
     - ``make coverage`` leaves out the 53 tests of ``dv/tests.list`` that
       ``dv/coverage_builds.tsv`` does not select, among them every test of
       the layout build and of ``gx_top_odd``, so they are not run under
       coverage in CI.
   * - Reads past the end of an array
     - Elaboration warning
     - ``make elab`` passes, but warns that a read can pass the end of
       arrays whose depths are not powers of two: the 224-word RAMs of each
       channel's trackers (``rtl/gx_chan_tracker.sv`` and
       ``rtl/gx_chan_tracker_cpl.sv``) and the 224 copy records of the class
       (``borrow_info`` of ``rtl/gx_chan_class_borrow.sv``). Every index is produced
       by a counter or a free list that stays below the depth. The RAM wrapper
       asserts in simulation that every enabled address lies below its depth,
       and assertions check the ring indices of the copy buffer tags and the
       pool index of every copy record read, but a netlist would read any
       value past the end. The pool's copy marks, the class's write failure
       marks and the share limiter's 17 buckets no longer warn, because their
       lookups are padded to the index range or decoded per entry. The removal
       index of the hot-page tracker is only as wide as the hosts of the
       build, and the small build no longer warns on it.
   * - Mutant M34
     - Waived
     - M34 (``rtl/gx_hot_table.sv``) breaks a tie of the candidate sort on a
       lower or equal index instead of a lower one. The two forms differ only
       at the place of the target entry itself, when its estimate equals the
       new one, and both then leave the entry where it was. While the order
       stays sorted, which its assertions check, no test can kill it. The
       equivalence check of ``gx_hot_table`` ran out of its 600 s budget at
       64 candidates and at the two of the proof build, and the miter of
       ``formal/mutants/miter.sh`` gave no answer in 400 s, since a proof
       needs the sort order as an invariant. The row is waived, the second of
       the two waivers the mutant rules allow.
   * - Grant gap after a host ran alone
     - Failing test
     - ``gx_top_alone_then_all_large`` and ``gx_top_alone_then_all_small`` run
       one host alone on a far channel and then every host, with the far round
       trip cut to 8 cycles, and require AR and AW valid in at least 95% of
       the cycles with every host backlogged. With sub-queues of 14 entries
       the large build passes with 99.9 to 100.0% in each direction and a
       longest gap of 134 cycles against T(h) of 165, and the small build gives
       86.4% in each direction (68.0% at 8 entries). Both figures hold for
       the test's placement and walk, which set them. Memory is always
       ready. Host h owns pool pages 64h to 64h + 63 and walks its pages
       c + 16k and c + F + 16k (k = 0 to 3) of far channel c of F in the
       order c, c + 16, c + 32, c + 48, c + F, c + F + 16, and so on, the 64
       lines of a page in a row, reading even lines and writing odd ones. The
       bank hash puts its table lines 4h to 4h + 3 on banks 0, 1, 2, 3 for
       host 0 and 1, 0, 3, 2 for host 1, so on the small build the two
       streams, while in step, are on different banks. Placements or walks
       that let two streams meet at one bank can give less, on both builds;
       no test measures them. The credits now cover the
       credit loop (*Translated sub-queues* in the microarchitecture). The
       loss left is at the banks. A host's stream stays on one bank for a
       page, and when the two streams pass one bank, the bank grants one
       request per cycle between them, the queue of the waiting host fills
       and its decoder stops. Bank queues of 16 entries gave 98.2%, but they
       let every host hold more requests inside the block, and the victims of
       ``gx_top_isolation_large`` then saw 13.9 to 25.8% more read latency
       than without the aggressor, against 7.5 to 17.2% with bank queues of
       8, so the queues stay at 8. Deeper queues with a limit on the requests that one host
       holds in all the bank queues together might serve both tests. That was
       not tried, because the decoder would need the pops of every bank.
       ``gx_top_alone_then_all_small`` stays in ``dv/tests.list`` marked as a
       known issue.
   * - Hot pages missed by the sampler
     - Limitation
     - The hot-page tracker takes one sample per far channel and cycle and
       drops the others (*Hot-page tracker* in the microarchitecture), so
       with ``SAMPLE_LOG2`` at 0 a touch that meets a touch of another host
       on another bank, bound for the same far channel, is not counted. In
       ``gx_top_slots16_large`` with sub-queues of 12 entries, the other
       hosts' traffic moved by a few cycles and both touches of one of the
       eight hot pages met such touches. The tracker never held that page,
       and the policy engine promoted only the other seven, 460 to 1,020
       cycles after their touches. The promotion count stayed at 7 because
       the test turns automatic promotion off when its wait ends. The
       sub-queues did not stall. The test now touches again, every 2,048
       cycles, each hot page that has not started copying, and with
       ``xq_depth`` at 12 and at 14 it then started all eight in 2,163
       cycles (``make test``). A host whose few touches of a page fall in
       cycles taken by other hosts can still miss a promotion that its
       accesses would earn. The drops are counted in ``sample_drops``.
   * - Copy rate against the class share
     - Missed target, failing test
     - By *Migration* a far channel copies min(s / 4096, T / R) lines per
       cycle, so a page should take 512 cycles at share 512 and 128 at 2048.
       ``copy_rate_large`` (``make test``) measures 512.0 and 128.0 cycles a
       page, and ``gx_top_slots16_small`` 510 and 128 on its far channel, so
       both pass. ``gx_top_slots16_large`` measures 511 to 513 cycles a page
       at 512 and 131 to 135 at 2048 on its two far channels while its eight
       pins run, with sub-queues of 14 entries (152 to 156 at 2048 with 8,
       where the host ran out of sub-queue credits). These are the best
       figures after two attempts, and the target stays missed. A channel
       issues at most one class read every two cycles, because one class read
       per direction waits for acceptance at a time, and at 2048 that is
       exactly the share, so a cycle without a token in the copy-read queue
       is never made up. The pins are pages of one host whose table entries
       sit in one bank for long stretches, and that bank passes one migration
       operation per cycle for both far channels, so it must send a token in
       every cycle. A probe of the 2048 run counted 1,334 tokens sent in 1,400
       cycles; in 95 cycles a slot had a token to send and none was sent, 31
       of them for an install or a commit and 64 in which the bank was not
       ready for the host. The fix would let the bank pass a token beside an
       install or a commit, or take the host's token in a cycle it is not
       ready for another operation; neither is in this version. A pick of the
       token behind a token in the read issue stage was tried as the second
       attempt and was not kept: it left the figures at 2048 unchanged (134
       and 131 cycles), and the isolation test's victim latency moved by
       several points either way between seeds. At 512 the test counts reads
       only in the cycles with all eight commands in flight, which leave out
       the 18 cycles of each command push, and there it counts 598 reads where
       599.25 are expected, just outside the one read that the check allows.
       From the first to the last copy read the run makes 768 reads in 6,137
       cycles on each far channel, within the share. The test stays in
       ``dv/tests.list`` marked as a known issue.
   * - Request of a host whose running migrations reach its slot limit
     - Limitation
     - A migration request of a host that already runs ``HOST_SLOT_LIMIT``
       migrations is refused, and the ``PIN`` or ``DEMOTE`` command behind it
       completes ``FAILED``. The engine takes one request at a time, and a
       wait for a whole copy in its request register would hold back every
       other host's migrations. A request that finds no slot free, or whose
       host reaches its limit, only because some slots still drain after
       their migrations have reported waits for a drain instead, since a
       drain lasts only until the held writes of its slot have completed.
   * - Policy actions on a page that changed in flight
     - Weakness by design, not simulated
     - Once a swap demotion has been sent, the host's kept page can still
       leave before the promotion that the demotion makes room for (pinned by
       a command, fallen below the bound or cleared at an epoch advance). The
       demotion has then used its unit of budget with no promotion after it.
       A migration already requested is not taken back, so the engine only
       drops a swap whose kept page leaves before its demotion is sent (see
       *Policy engine* in the microarchitecture). No data moves wrongly.
   * - Tracker reservations that take the whole pool
     - Limitation
     - When the ``HOST_TRACKER_MIN`` registers add up to the host trackers of
       a channel or more, a host without a reservation holds at most one
       tracker of the channel at a time, so it completes one access per
       round trip of the channel, whatever it offers. A
       reserved host can find one of its trackers on loan to each such host
       and wait for it. No figure of the requirements binds this setting.
   * - Lines lost in a fully locked remap cache set
     - Limitation
     - A line whose table write-back failed is put back in the cache locked.
       When every way of its set already holds a locked line it is dropped,
       and the entry changes it held are lost, with the ``TABLE_WRITE`` fault
       of the write-back as their record (interface specification, *Memory
       errors*). This follows a memory error and the fatal status, and later
       misses of the set fail, so no stale entry is returned with ``OKAY``.
   * - Write-back buffer cases not reached
     - Test gap
     - No test was seen to reach a fill that takes over the buffer entry it
       was served from (the remap bench reaches relocks that do), and no test
       makes list lines fail on two near channels in one cycle, which the
       epoch manager counts as lost faults. The check "misses wait while the
       write-back buffer is full" of ``gx_remap_tb`` fails with seed 10, on
       this design and on the one before the write-back repair, and passes
       with the listed seed. Its cause was not looked into.
   * - Specification gaps found by the latest tests
     - Specification gap
     - The tests of reclamation, failed write-backs, full reservations and
       lost faults had to assume these points, which the specification does
       not state: how many epoch advances after its epoch drains a freed
       frame shows in ``FREE_FAR`` (the tests allow two), how soon after a
       command completes its source frame shows in ``DFQ_COUNT`` (100 cycles
       allowed), how the remap cache set of a table line is chosen (the tests
       space lines by banks times sets), whether each miss in a fully locked
       set logs a ``TABLE_READ`` fault of its own (one per miss assumed), and
       the 44-bit byte address of the line as the info of ``HOST_MEM``.
   * - Refills of other hosts' table lines in ``hot_lines``
     - Test gap
     - The test pushes hot table lines out of the remap cache with reads of
       the last host, of ten table lines at multiples of banks times sets
       from each hot line. The last host's own line is read from the table 6
       to 26 times a run, but the line of every other host only 1 to 6 times,
       its cold miss included. The reason was not found, since the
       specification gives neither the set index nor the replacement order
       beyond least recently used. Fills that carry a request during copies
       are therefore mostly fills of the last host's line, and those of the
       other hosts come mostly from the cold start.
