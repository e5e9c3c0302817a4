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
     - Missed target, failing test
     - On the integrated design ``gx_top_isolation_large`` (20,000 cycles)
       puts every victim's mean read latency 17.1 to 21.5% above its run
       without the aggressor, against at most 15%, while every victim gets
       95.1 to 96.7% of its demand. The wait from request to bank grant rose
       from about 8 to 28 to 32 cycles, so the remap banks are the bottleneck:
       every fill of the aggressor now also costs its bank a write bubble, and
       a fill waits while another fill of its set is in the pipeline. With the
       rate tiers alone, before the single-port remap bank was merged, the
       ``make perf`` run (``gx_top_isolation_full_large``, 200,000 cycles after
       warm-up) measured 9.0 to 12.8% and the 20,000-cycle test 10.4 to 15.1%,
       against 21 to 27% without the tiers. The 200,000-cycle run has not been
       repeated on the integrated design. Per stage in that earlier run, with
       the aggressor against without it: request to bank grant 13.6 to 17.5
       against 6.5 to 7.7 cycles, bank grant to translated queue 4.0 in both,
       translated queue to AR 7.4 to 8.5 against 5.2 to 6.0, AR to R 84.2 to
       84.7 against 84.1, and R to response 4.8 to 4.9 in both. The test stays
       in ``dv/tests.list`` marked as a known issue.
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
     - Limitation
     - ``make synth`` meets the 2.5 ns clock at the slow corner with 32 ps to
       spare by the synthesis estimate of the layout. The latest path runs
       from a host's ingress queue to the page stage of its decoder. The
       build missed by 293 ps while the bank arbitration drove the RAM address
       and every macro RAM wrapper registered a delayed write, a kept write and
       its output at the RAM's width, and by 219 ps while a channel searched
       its 224 pool trackers for a copy's write response in the cycle of the
       response. That run formed the deferred-free queue's line counts a
       cycle ahead of its spill and fill decisions, a change that had removed
       a 4 ps miss on an earlier build. The change kept ``epoch-prove`` from
       finishing in 15 minutes where it had taken 3, so it was taken back, and
       the build has not been synthesized since. Nothing is placed or routed,
       hold is not timed, and ``make pnr`` is not built.
   * - Size of the large build
     - Observation
     - 2.53 million cells, 0.62 million registers and 642,000 um2, of which
       280,000 um2 are 768 macros, by ``make synth``. By the rough count that
       synthesis prints while it runs, the reads of the per-host egress
       queues make almost half of the gates. The hot candidate tables and the
       accessed-bit arrays in flops are the other large parts.
   * - Gaps of the formal proofs
     - Limitation
     - The read after a commit (migration engine) is proved only to depth 24,
       because neither unbounded engine finished in about 10 minutes. The host
       ports are proved only bounded too: one response per request, within 10
       cycles, with two tags in use and the memory and the host never waiting
       (depth 18), and no extra response with four tags (depth 12). A longer
       wait or more tags give a longer response bound that is not proved. The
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
       ``host.all_tags_outstanding`` is hit by no test, because no host can
       reach 256 outstanding requests (see *256 tags outstanding*), so the
       target fails until one does. CI leaves coverage out until a run fits
       its time and the cover points can be hit.
   * - Sketch rule of the reference model
     - Test weakness
     - The hot-page sketch raises only the smallest counters of a page, but the
       top-level reference model still raises every counter. The two agree
       while some row of every page holds a counter of its own, which is true
       in every top-level test today, so a test with dense collisions would
       report the model's error as a design fault.
   * - Tag reuse after a flush
     - Test gap
     - *Host ports* frees every tag of a port while its ``flush_done`` is
       high, but no test reuses a tag right after a flush.
   * - Reads past the end of an array
     - Elaboration warning
     - ``make elab`` passes, but warns that a read can pass the end of six
       arrays whose depths are not powers of two: the 80-word write-data
       buffer of each host port (``u_wdb`` of ``rtl/gx_host_ingress.sv``), the
       224-word RAMs of each channel's trackers (``rtl/gx_chan_tracker.sv``)
       and the 224 copy-owned flags of the pool (``rtl/gx_chan_pool.sv``),
       the 12-line RAMs and tags of a near channel's copy buffer part
       (``rtl/gx_copy_buffer.sv``), and the 17 buckets of the share limiter
       (``rtl/gx_share_limiter.sv``). Every index is produced by a counter or
       a free list that stays below the depth, and the RAM wrapper asserts in
       simulation that every enabled address lies below its depth, but no
       assertion checks the pool flags, the copy tags or the buckets, and a
       netlist would read any value past the end. The removal index of the
       hot-page tracker is only as wide as the hosts of the build, and the
       small build no longer warns on it.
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
   * - Faults of the table walker when both near channels fail at once
     - Limitation
     - The walker keeps two pending faults per near channel and drops further
       ones. It takes errors on both near channels in nearly every cycle.
   * - ``TABLE_WRITE`` fault of a table-init write
     - Limitation
     - It carries no address.
   * - Host weights at the channels
     - Failing test
     - ``gx_top_weights_large`` backlogs all eight hosts (weights 1, 1, 2, 2,
       4, 4, 8, 8) on far channel 0. With reads the channel is valid in every
       cycle and every host gets its weight share to within 0.1%. With writes
       the shares are within the tolerance, but AW is valid in only 90.9% of
       cycles (0.686 AW per cycle where the memory accepts 0.75), so the
       hosts are held ahead of the channel and the test fails its check that
       the channel is the narrow point. At a memory that accepts every cycle,
       the hosts of weight 8 got 25.7% of the AW grants against 26.7%.
       ``gx_top_weights_small`` (weights 1 and 3) gave each host 50.0% of the
       grants in each direction with the channel busy in every cycle, at a
       memory that accepts every cycle. Both stay in ``dv/tests.list`` marked
       as known issues.
   * - Grant gap after a host ran alone
     - Failing test
     - ``gx_top_alone_then_all_large`` and ``gx_top_alone_then_all_small`` run
       one host alone on a far channel and then every host, with the far round
       trip cut to 8 cycles. The test requires the channel's AR and AW valid
       in at least 95% of the cycles with every host backlogged, because T(h)
       holds only for a host that always has an eligible head, and both builds
       give 50.2 to 50.3% in each direction, so the hosts wait ahead of the
       channel arbiter and the cause of that limit is not yet known. On the
       large build one gap of host 1 reached 168 cycles against T(h) of 165
       (weights 1, share 512, ``RATE_BURST`` 16). Both tests stay in
       ``dv/tests.list`` marked as known issues.
   * - 256 tags outstanding
     - Failing test
     - *Host ports* lets a host have all 256 tags outstanding, whatever its mix
       of reads and writes. The block stops taking a host's requests once it
       holds 128 reads or 64 writes of that host, plus the 16 requests of its
       request queue. Behind memory that holds every access for 3,000 cycles,
       a host reaches 145 outstanding requests with reads only, 80 with writes
       only and 188 with one write in four, and 189 with one write in four
       when it withholds its response credits. No mix can reach 256: 128 reads
       and 64 writes with a full request queue give about 209. The read-return
       entries and the write-data buffer entries of *Reservations* in the
       microarchitecture are therefore too few by 128 and 192. Requests that
       reuse a tag in the cycle of its response are accepted.
       ``gx_top_tags_large`` and ``gx_top_tags_small`` stay in
       ``dv/tests.list`` marked as known issues, and the cover point
       ``host.all_tags_outstanding`` is still not hit.
   * - Copy rate against the class share
     - Missed target, failing test
     - By *Migration* a far channel copies min(s / 4096, T / R) lines per
       cycle, where T is the 16 copy trackers and the shared trackers that no
       ``HOST_TRACKER_MIN`` reserves, and R the far round trip. The share is
       the smaller term in these tests, so a page should take 512 cycles at
       share 512 and 128 at 2048. After two changes (a copy buffer per source
       channel, then copies on shared pool trackers) ``copy_rate_large``
       measures 514.6 cycles a page at 512 and 167.9 at 2048, where it
       measured 514.6 and 503.7 before the pool trackers.
       ``gx_top_slots16_large``, counting while eight commands are in flight,
       measures 522 to 535 cycles a page at 512 and 175 to 178 at 2048 on the
       far channels, and ``gx_top_slots16_small`` 516 and 141 on its one far
       channel (1,100 at both shares before). Each test asserts the share's
       figure to within one read, so all three fail by 1 to 5% at 512 and by
       10 to 39% at 2048, and stay in ``dv/tests.list`` marked as known
       issues. Where the rest of the time at 2048 goes (copy issue after the
       limiter, buffer release, write trackers on the near channel) is not
       measured. Sixteen migrations at once, one of them aborted by a copy
       error, work on both builds, and ``migration.all_slots_busy`` is hit on
       both.
   * - Victim miss behind an aggressor's table reads
     - Failing test
     - ``gx_top_table_backlog_small`` has host 1 miss on every read, so that
       its table reads fill the class at share 512, and measures 48 misses of
       host 0. They take 258 to 280 cycles against the bound of 228 that the
       test derives from *Channel sharing* (its table read behind at most the
       class transfer in flight and one turn of the other host). That is about
       eight class slots of waiting where the bound allows three. The bound
       meets the assumptions of *Channel sharing*: the memory accepts every
       cycle, the victim has one request outstanding, so it waits for no
       hazard, tracker or write data, and its table queue has been empty in
       the last ``RATE_WINDOW`` cycles. The table reads are taken from the
       class in arrival order instead of from one queue per host by the two
       tiers, which the guaranteed-rate arbitration adds. On the large
       build, whose bound of 294 cycles allows a turn of each of seven other
       hosts, the longest of 48 misses takes 217 cycles and the test passes.
       The small test stays in ``dv/tests.list`` marked as a known issue.
