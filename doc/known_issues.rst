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
     - Failing test, full-length run not repeated
     - ``gx_top_isolation_large`` (20,000 cycles) fails on the merged design.
       Victim 1 sees 15.3% more mean read latency than without the
       aggressor, against at most 15%, and the other six 7.2 to 14.4%. Every
       victim gets 95.7 to 97.3% of its demand. The tree before the change
       register of the remap bank gives exactly these figures, and so does
       the change register, because the RAMs write its line at once when the
       write queue is empty. Without that rule the change register cost more
       write bubbles and gave 15.7% and 17.3% for victims 1 and 5. The
       figures of 9.1 to 14.9% and 95.3 to 98.2% were measured before the
       latest merges, with three victims within 0.7 points of the target.
       Per stage, from that run, with the aggressor against without it:
       request to bank grant 15.6 to 24.4 against 7.3 to 9.9 cycles, bank
       grant to translated queue 5.0 in both,
       translated queue to AR 6.3 to 9.7 against 5.8 to 7.2, AR to R 83.6 to
       84.7 against 83.6 to 84.3, and R to response 4.7 to 4.8 against 4.9 to
       5.0. The bank wait is still the largest term. It is now mostly victims
       queueing behind each other in the cycles left after the aggressor's
       grants within its rate (its lookup and its fill with the request, two
       per miss), not write bubbles. Before the write queue drained into free
       cycles and fills carried their request, the test measured 17.1 to
       21.5% with a bank wait of 27.4 to 32.1 cycles. The ``make perf`` run
       over 200,000 cycles after warm-up (``gx_top_isolation_full_large``),
       which the target names, has not been repeated on the integrated
       design.
   * - Dropped sample in ``gx_top_tiering_small``
     - Failing test, test gap
     - The phase of exact counts issues one far access every four cycles and
       requires that no hot-page sample is dropped. Two banks that translate
       far requests in one cycle drop one sample by *Hot-page tracker* in the
       microarchitecture, and the pacing at the host port does not keep the
       banks apart: a host whose sub-queue credits run out at the far channel
       queues in its bank, and the bank then grants back to back. Since the
       bank write queue drains into free cycles and fills translate their
       request, the timing of the earlier phases differs, one grant of bank 0
       meets one of bank 3, and the test reports one dropped sample. The
       histograms still match. The test stays in ``dv/tests.list`` marked as
       a known issue until it paces by translation or allows for the drops.
   * - Zipf target at full size
     - Missed target
     - At full size, measured before the copies were moved onto pool
       trackers, one host of 65,536 pages on the large build was served 73.8%
       from near after eight epochs (``make perf``,
       ``gx_top_zipf_full_one_large``), and two hosts on the small build 58.7%
       (``gx_top_zipf_full_small``), against a target of 85%. Neither run has
       been repeated on the integrated design, whose faster copies brought the
       reduced test ``gx_top_zipf_large`` (two hosts of 1,024 pages, epochs of
       2^14 cycles) from 76.6% to 88.7%. Before the copy change most of the
       loss was the number of pages moved: the flight table was full for 94%
       to 99% of every epoch, so promotions waited for copies to end. The
       first epoch promotes almost nothing, because no histogram exists until
       it ends. The choice of pages cost 6.1 points at full size (73.9% and
       80.0% with 7,048 pages), because a page of rank 12,000 is sampled
       about once in eight epochs and the sketch of a single epoch cannot
       rank it. The eight-host full size has not been run.
   * - Copy rate
     - Observation
     - In ``gx_top_commands_large``, 64 pins with eight commands queued took
       about 70,000 cycles, about 1,100 cycles a page. No target binds this
       figure directly, but the Zipf target needs faster copies.
   * - Hold of the layout build at the fast corner
     - Missed target
     - ``make pnr`` routes the layout build with no DRC violation and meets
       setup at both corners, but 89 endpoints miss hold at BC by up to
       14.0 ps: 82 outputs and 7 inputs of register file macros. The worst
       path runs from ``u_top.g_chan[1].u_chan.u_axi.u_w_fifo.storage[0][219]``
       to the output ``far_axi_req[300]``. Output hold is checked against the
       late latency of the virtual port clock (576 ps, the arrival of the tree
       at WC), while the data leave at the BC arrival of about 245 ps, so every
       output path is padded by some 200 ps of hold buffers, and the repair,
       which works on estimated wires, left too little after extraction. A
       hold margin of 50 ps on every endpoint added about 100,000 hold
       buffers, raised the violations of the router's first pass from 55,000
       to 72,000, and the router was killed when the machine ran out of
       memory, so that margin was taken back.
   * - Clock of the large build
     - Missed target
     - ``make synth`` misses the 2.5 ns clock at the slow corner by 78 ps by
       the synthesis estimate of the layout (2,702,144 cells, 604,536
       registers, 904 macros). This is the first run of the large build under
       the virtual port clock of ``syn/gx_top.sdc`` and with the change
       register of the remap bank. The run before both had 58 ps to spare,
       and a run of the tree before the change register under the new
       constraints was stopped before it finished, so the two are not
       compared path for path. The latest path of the whole design runs in
       bank 2 from the register of the migration operation in the bank queue
       (``u_queue.mop_in``) to an MSHR payload (``u_mshr.payload[7]``). The
       latest paths that the estimate lists by module are, with their slack:
       the fault register of the epoch manager to the completion record of a
       channel tracker (``cpl_info``), 20 ps; the way-select stage of the
       remap lookup to the write-back buffer's ``available``, 26 ps; the read
       stage of the remap lookup to ``select_line``, 44 ps; and, inside the
       channel, the tracker's ``cpl_info`` to itself, 4 ps. The path from the
       translation stage into the write queue and the access bits of the
       remap store, which missed by 157 ps in the store's own estimate, is
       gone, because the store now registers the line change first. The bank
       alone (``make synth SYNTH_TOP=gx_remap_bank``) meets the clock with
       42 ps to spare, its latest path running from the read stage of the
       lookup to ``select_line``. The same tree without the change register
       had 18 ps under the same constraints, and with the change register but
       before its line could be written to the RAMs at once, 116 ps. The
       large build was synthesized at that last state, without the select
       that the direct write adds in front of the RAMs' write data, and has
       not been synthesized since. It is not placed or routed, and its hold
       is not timed.
   * - Per-tag host port in layout
     - Limitation
     - The layout build keeps the free-list host port, so the host port with
       a row per tag of the large and small builds is timed only by
       ``make synth``.
   * - Size of the large build
     - Observation
     - 2.70 million cells, 0.60 million registers and 691,000 um2, of which
       317,000 um2 are 904 macros, by ``make synth``. By the rough count that
       synthesis prints while it runs, the reads of the per-host egress queues
       make almost half of the gates. The hot candidate tables and the
       accessed-bit arrays in flops are the other large parts.
   * - Gaps of the formal proofs
     - Limitation
     - The read after a commit (migration engine) is proved only to depth 24,
       because neither unbounded engine finished in about 10 minutes. The host
       ports are proved unbounded to give no extra or wrong response with four
       tags in use, and a response within 15 cycles with two tags in use while
       the bank queue, the memory and the host each wait at most 2 cycles. The
       response bound with more tags in use or longer waits is not proved. The
       grant bound of the channel arbiter is proved with two hosts, weights
       below 4, and ``RATE_BURST`` and ``RATE_WINDOW`` below 4 at share 0 and
       below 2 at shares 512 and 2048. The frame-reuse proof never spills the
       deferred-free queue or a stack to near memory at its size. Yosys's
       ``opt_dff -sat`` crashed now and then on the host-port harness before
       the word-level pass was run ahead of it, and a return of that crash
       fails ``make formal``. ``formal/README.rst`` has the details.
   * - Grant bound of the bank arbiters
     - Specification gap
     - The bank arbiters keep the rate counters of *Channel sharing*, but no
       grant bound is stated or proved for them. Their unoffered cycles are
       scanner visits, which ``SCAN_INTERVAL`` paces but no share limits.
   * - Line and branch coverage
     - Not in CI, not measured on the current design
     - ``make coverage`` is built but is not run by CI, and no run over the
       current design has finished. The one full run was started on a shared machine that had
       about 25 runnable jobs on its 8 cores, and was stopped after about 23
       minutes, still compiling its first four builds. The only full result is
       from the design before the hot-page tracker, the cold scanner and the
       automatic policy: 99.0% of lines and 98.6% of branches, 28 of 34 cover
       points, 51 minutes on three cores. On the same loaded machine the unit
       tests of the tiering units alone (``tracker_*``, ``scanner_*``,
       ``gx_control_tb``, ``gx_tiering_tb``) gave 98.3% of the 479 lines and
       97.5% of the 394 branches of the files they compile, with every line of
       ``gx_hot_sketch.sv``, ``gx_hot_table.sv``, ``gx_cold_lists.sv`` and
       ``gx_policy_auto.sv`` hit. That run took 24 minutes, 37 CPU minutes of
       which were its seven builds, while the tests took 10 s or less each.
       The instrumented build of the large top alone took 25 CPU minutes, and
       ``gx_top_main_large`` ran for 204 CPU seconds. The full run therefore
       needs roughly four CPU hours, about half an hour on 8 free cores but
       two hours on two, which would take CI past its 120 minutes. No test is
       sized in ``dv/coverage_sizes.tsv`` yet, because no run has measured the
       instrumented time of each test. The cover point
       ``host.all_tags_outstanding`` is hit by ``gx_top_tags_large`` (not by
       ``gx_top_tags_small``, see *256 tags outstanding, small build*), but no
       coverage run has counted it yet. CI
       leaves coverage out until a run fits its time.
   * - Reads past the end of an array
     - Elaboration warning
     - ``make elab`` passes, but warns that a read can pass the end of
       arrays whose depths are not powers of two: the 224-word RAMs of each
       channel's trackers (``rtl/gx_chan_tracker.sv``),
       the 12-line RAMs and tags of a near channel's copy buffer part
       (``rtl/gx_copy_buffer.sv``), and the 224 copy records of the class
       (``borrow_info`` of ``rtl/gx_chan_class.sv``). Every index is produced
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
   * - Host weights at the channels
     - Failing test
     - ``gx_top_weights_large`` backlogs all eight hosts (weights 1, 1, 2, 2,
       4, 4, 8, 8) on far channel 0, behind a memory that takes addresses and
       data in 75% of cycles at random. With reads every host gets its weight
       share to within 0.1%. With writes AW is now valid in 100.0% of cycles
       (0.707 AW per cycle), but the two hosts of weight 8 get 3,719 and 3,714
       grants where their share is 3,771 with a tolerance of 50 (26.3% against
       26.7%). Their sub-queues at the channel run empty in about 0.5% of
       cycles while their requests are still on the way from the banks, and
       each time the deficit round robin ends their turn. The test stays in
       ``dv/tests.list`` marked as a known issue. ``gx_top_weights_small``
       passes since write data no longer waits for its address.
   * - Grant gap after a host ran alone
     - Failing test
     - ``gx_top_alone_then_all_large`` and ``gx_top_alone_then_all_small`` run
       one host alone on a far channel and then every host, with the far round
       trip cut to 8 cycles, and require AR and AW valid in at least 95% of
       the cycles with every host backlogged. Both builds gave 50.2 to 50.3%,
       because a channel returned one completion, and so freed one tracker,
       per cycle, which held its reads and writes together to one per cycle.
       Completions now leave on a read and a write port, and the large build
       passes with 99.9 to 100.0% in each direction and a longest gap of 144
       cycles against T(h) of 165 (it was 168). The small build then gave
       57.9%, because a sub-queue that alternates reads and writes issued one
       entry every two cycles. With the entry behind a head now picked for the
       other direction, it gives 68.0% in each direction, with a longest gap of
       5 cycles against 42. Each of its two hosts sends only 0.68 requests per
       cycle: a host's stream stays on one page, so it passes one bank, and
       the eight sub-queue credits of that host and bank cover about 12 cycles
       of the loop from bank admission to the return of the credit. A trial
       with 16 credits, not kept, gave 86.4%, with the host ports then
       limiting. ``gx_top_alone_then_all_small`` stays in ``dv/tests.list``
       marked as a known issue.
   * - 256 tags outstanding, small build
     - Failing test
     - *Host ports* lets a host have all 256 tags outstanding, whatever its mix
       of reads and writes. The host port buffers now have a row per tag
       (*Host port buffers* in the microarchitecture), and
       ``gx_top_tags_large`` reaches 256 in every case. In the small build,
       behind memory that holds every access for 3,000 cycles, a host reaches
       256 with reads only, with one write in four and with its response
       credits withheld, but 255 with writes only. All of its requests go to
       one table line, and so to one bank, and to the one far channel. There
       the host held 223 trackers with none left free, and the 16 requests
       of its request queue and 16 between the queue and the trackers make up
       the rest. A write takes two sub-queue credits at bank admission, so a
       bank holds fewer writes than reads. The host port holds no request back
       here, so the missing request is a limit of the bank and the channel.
       ``gx_top_tags_small`` stays in ``dv/tests.list`` marked as a known
       issue.
   * - A promoted page promoted again
     - Failing test
     - ``gx_top_tiering_large`` (its fixed seed) promotes only 63 of 64
       candidates within the epoch of its exact-count phase. The policy
       engine asks again for host 7's page 563 12 cycles after its promotion
       committed, gets ``IN_PLACE`` back, and never asks for page 24 of host
       7. The flight table drops a page at its done report, while the hot
       table forgets it a few cycles later, so a candidate read in that window
       can pass the flight compare and be promoted twice. The test passes
       with the channel timing before the completion ports and the reordering
       in the sub-queues, and the race was not seen there in three seeds. The
       policy engine and the hot-page tracker were not changed. The test stays
       in ``dv/tests.list`` marked as a known issue.
   * - A sample dropped after a hazard wait
     - Failing test
     - ``gx_top_tiering_small`` (its fixed seed) reports one dropped sample in
       its first counts, where it expects none because its hosts space their
       far accesses 4 cycles apart. A read of host 0 meets an outstanding write
       of its line and waits a far round trip for its response, host 0's
       sub-queue fills, and the requests held behind it are translated back to
       back. The last of them reaches the far sketch in the same cycle as a
       translation of host 1 in another bank, and *Hot-page tracker* drops one
       of them. The spacing at the hosts therefore does not keep the
       translations of a far channel apart. The test passed with the channel
       timing before this branch's changes, and passes with another seed. It
       stays in ``dv/tests.list`` marked as a known issue.
   * - Copy rate against the class share
     - Missed target, failing test
     - By *Migration* a far channel copies min(s / 4096, T / R) lines per
       cycle, where T is the 16 copy trackers and the shared trackers that no
       ``HOST_TRACKER_MIN`` reserves, and R the far round trip. The share is
       the smaller term in these tests, so a page should take 512 cycles at
       share 512 and 128 at 2048. ``copy_rate_large`` measures 514.6 cycles a
       page at 512 and 167.9 at 2048. ``gx_top_slots16_large`` measures 522 to
       539 cycles a page at 512 and 174 to 178 at 2048 on the far channels,
       and ``gx_top_slots16_small`` 515 to 516 and 140 to 141 on its one far
       channel. Each test asserts the share's
       figure to within one read, so all three fail by 1 to 5% at 512 and by
       10 to 39% at 2048, and stay in ``dv/tests.list`` marked as known
       issues. At 2048 a probe of ``copy_rate_large`` over 5,000 cycles found
       no wait after the limiter (a copy read issues in the cycle its token
       reaches the class, and the token queue was empty in 63% of cycles), no
       wait in the copy buffer (it held less than one line on average) and
       few waits at the near channels (a copy write waited in 8% of the cycles
       it was offered). The far part's 64 reservations were all in use
       in 42% of cycles. A reservation lives about 140 cycles: 3 from its grant
       to the token, and 135 from the token to the read data, at the memory
       model's far round trip of 126 cycles. The part therefore allows at most
       0.46 lines per cycle (140 cycles a page), whereas 64 / R assumes a
       reservation lasts one round trip. In another 21% of cycles no slot
       asked for a line, because only 7.6 of the 16 slots were busy on average
       and the copying ones had reserved all their lines. Neither the part
       size nor the supply of migrations is in the channel, and neither was
       changed. The loss of 1% at 512 was not examined.
   * - Victim miss behind an aggressor's table reads
     - Failing test
     - ``gx_top_table_backlog_small`` has host 1 miss on every read, so that
       its table reads fill the class at share 512, and measures 48 misses of
       host 0. They take 226.5 cycles on average and at most 243 against the
       bound of 228 that the test derives from *Channel sharing* (its table
       read behind at most the class transfer in flight and one turn of the
       other host), and 21 of them go over. The bound meets the assumptions
       of *Channel sharing*: the memory accepts every cycle, the victim has
       one request outstanding, so it waits for no hazard, tracker or write
       data, and its table queue has been empty in the last ``RATE_WINDOW``
       cycles. The small build has the per-host table-read queues and the two
       tiers of the class, and they work: a victim's table read enters its
       queue in the cycle after it reaches the class port, beside the
       aggressor's full queue, and issues at the next paced class slot, at
       most 8 cycles later. The time is spent before the class port, where the
       victim's table read arrives 28 to 56 cycles after its host request
       (measured on 30 misses), against the 13 cycles of one bank pass that the
       bound allows. That path (bank queue, bank arbitration and the miss path
       to the walker) was not examined further. On the large build, whose
       bound of 294 cycles allows a turn of each of seven other hosts, the
       longest of 48 misses takes 217 cycles and the test passes. The small
       test stays in ``dv/tests.list`` marked as a known issue.
