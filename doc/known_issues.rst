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
   * - Victim latency under an aggressor, short window
     - Failing test
     - With the rate tiers, the measurement of ``make perf``
       (``gx_top_isolation_full_large``, 200,000 cycles after warm-up) puts
       every victim's mean read latency 9.0 to 12.8% above its run without
       the aggressor, against a target of at most 15%, and every victim at
       96.4% of its demand or more, so the target is met there. Without the
       tiers the same test measured 21 to 27%. ``gx_top_isolation_large``
       measures the same case over 20,000 cycles, where victim 1 is 15.1%
       above and the others 10.4 to 13.2%. The burst and window settings that
       were tried over 20,000 cycles (16 and 64, 63 and 16, 63 and 0) gave
       means of 10 to 13% with one victim above 15% each time. Per stage in
       the 200,000-cycle run, with the aggressor against without it: request
       to bank grant 13.6 to 17.5 against 6.5 to 7.7 cycles, bank grant to
       translated queue 4.0 in both, translated queue to AR 7.4 to 8.5
       against 5.2 to 6.0, AR to R 84.2 to 84.7 against 84.1, and R to
       response 4.8 to 4.9 in both. The remap banks remain the largest part.
       The aggressor is charged about its share there (fills count twice), so
       it is within its rate in 32 to 40% of the cycles it waits and then
       shares the bank with the victims by weight. The test stays in
       ``dv/tests.list`` marked as a known issue.
   * - Zipf target
     - Missed target, failing test
     - After eight epochs, ``gx_top_zipf_large`` serves 72.1% of reads from
       near at its reduced size (two hosts of 1,024 pages), and one host of
       65,536 pages is served 73.4%, against a target of 85%. The hottest
       pages of the same number would serve 84.0% and 80.1%, so the choice of
       pages loses part of the share, and too few pages move. The full-size
       host gains about 900 near pages per epoch of 2^18 cycles, one every 290
       cycles, while the class share of 2,048 lets two far channels copy a page
       every 64 cycles. The hottest 12,400 pages carry 85% of its reads. The
       eight-host full size has not been run. The test stays in
       ``dv/tests.list`` marked as a known issue.
   * - Copy rate
     - Observation
     - In ``gx_top_commands_large``, 64 pins with eight commands queued took
       about 70,000 cycles, about 1,100 cycles a page. No target binds this
       figure directly, but the Zipf target needs faster copies.
   * - Clock of the large build
     - Missed target
     - ``make synth`` misses the 2.5 ns clock at the slow corner by the
       synthesis estimate of the layout. It missed by 660 ps with the scanner
       visits new in the bank arbitration. Registering migration operations
       before that arbitration brought it to 266 ps, with the latest path in
       the policy engine's cap decisions. Registering those brought the policy
       engine off the list, and the build then missed by 293 ps, with the
       latest path from the valid bits of a bank's write-back buffer to its
       accessed-bit registers, through the bank arbitration of cycle 4.
       Closing it needs the RAM read address registered, one cycle more in
       the bank, with the hazard checks of the walker and MSHRs extended to
       cover that stage. Nothing is placed or routed, hold is not timed, and
       ``make pnr`` is not built.
   * - Size of the large build
     - Observation
     - 2.76 million cells, 0.70 million of them registers, 643,000 um2 of
       which 247,000 um2 are 1,000 register-file macros (``make synth``). The
       eight hot candidate tables, the per-host egress queues read through 192
       read ports, and the 32 accessed-bit arrays in flops take most of the
       gates. The mapped RAM wrapper also adds three registers of the RAM's
       width to every macro instance to keep old data on a read in the cycle
       of a write and to hold its output.
   * - Gaps of the formal proofs
     - Limitation
     - The read after a commit (migration engine) and the one response per
       request (host ports) are proved only to depths 24 and 12, because
       neither unbounded engine finished in about 10 minutes. That every
       request is eventually answered is not proved. The grant bound of the
       channel arbiter is proved with two hosts, weights below 4, and
       ``RATE_BURST`` and ``RATE_WINDOW`` below 4 at shares 0 and 2048 and
       below 2 at share 512. The frame-reuse proof never spills the
       deferred-free queue or a stack to near memory at its size. Yosys's
       ``opt_dff -sat`` crashed now and then on the host-port harness before
       the word-level pass was run ahead of it, and a return of that crash
       fails ``make formal``. ``formal/README.rst`` has the details.
   * - Grant bound of the bank arbiters
     - Specification gap
     - The bank arbiters keep the rate counters of *Channel sharing*, but no
       grant bound is stated or proved for them. Their unoffered cycles are
       scanner visits, which ``SCAN_INTERVAL`` paces but no share limits.
   * - A request in the cycle of its tag's response
     - Specification gap
     - *Tags* does not say whether a request that reuses a tag in the cycle
       in which that tag's response is sent is accepted. The block accepts it,
       and the formal harness of the host ports follows the block.
   * - Line and branch coverage
     - Not in CI, not run on the current design
     - ``make coverage`` measures line and branch coverage of ``rtl/*.sv`` on
       Verilator over ``dv/tests.list``, with the exclusions of
       ``dv/coverage_waivers.tsv`` and the accepted gaps of
       ``dv/coverage_gaps.tsv``. Its only run was on the design before the
       hot-page tracker, the cold scanner and the automatic policy were added,
       where it gave 99.0% of lines and 98.6% of branches and hit 28 of 34
       cover points, and took 51 minutes on three cores. It has not been run
       since, so its waivers may name lines that have moved, and it is not in
       CI. The cover point ``host.all_tags_outstanding`` is hit by no test.
   * - Reads past the end of an array
     - Elaboration warning
     - ``make elab`` warns that an index can pass the end of three arrays: the
       forget match of the hot-page tracker in the small build (a host index of
       three bits against two hosts), and the flop RAMs of 80 and 224 words.
       The callers never present such an index, but no assertion checks the
       tracker's host index, and a netlist would read any value there.
   * - Mutant M06
     - Waived
     - M06 (``rtl/gx_csr.sv``) cannot change the outputs, and its equivalence
       was proved before the histogram readout and the policy registers were
       added. The check of the larger control block now runs out of its 600 s
       budget, so the row is waived instead of proved.
   * - Kill of mutant M17
     - Test weakness
     - M17 (``rtl/gx_chan_pool.sv``) is killed only by the slow-egress phase of
       ``gx_chan_tb``, and only with the random draws that phase sees at the
       test's seed. Reordering the phases of that test can let it survive.
   * - A set whose every way holds a locked line
     - Limitation
     - Further misses to that set wait forever. It takes as many failed table
       write-backs in one set as there are ways, after the fatal status is
       already set.
   * - Faults of the table walker when both near channels fail at once
     - Limitation
     - The walker keeps two pending faults per near channel and drops further
       ones. It takes errors on both near channels in nearly every cycle.
   * - ``TABLE_WRITE`` fault of a table-init write
     - Limitation
     - It carries no address.
   * - A bypassed completion held at the channel output
     - Test gap
     - The channel offers a read completion from a bypass register in the
       cycle after its R beat. No test holds such a completion waiting (the
       egress lowers its ready only after a take), so only an assertion that a
       waiting completion stays stable protects that case.
   * - Directed tests of two pipeline model counterexamples
     - Test gap
     - The RTL masks ways with replays pending out of the victim choice and
       reserves write-back buffer room for every fill in the pipeline, but no
       directed test replays the model's counterexample traces, and no check
       shows that the unit tests reach those cases.
