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
     - ``gx_top_isolation_large`` measures each victim's mean read latency 21
       to 27% above its run without the aggressor (22 to 25% over 200,000
       cycles), against a target of 15%. Bandwidth, near-channel reads and the
       class share are met. The whole increase, about 25 cycles, lies between
       the request and its AR, alike on the near and the far channels, while
       no channel carries more than 0.94 reads per cycle and the table reads
       stay at 0.08 per cycle on each near channel, below the share of 0.125.
       The channels and the class limiter are therefore not full. The remap
       banks probably are: the victims take 3.5 of the four translations per
       cycle, and the aggressor's misses, fills and replays take its eighth of
       the bank grants. The test stays in ``dv/tests.list`` marked as a known
       issue.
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
       request is eventually answered is not proved. The grant bound is proved
       for weights below 8 only. The frame-reuse proof never spills the
       deferred-free queue or a stack to near memory at its size. Yosys's
       ``opt_dff -sat`` crashed now and then on the host-port harness before
       the word-level pass was run ahead of it, and a return of that crash
       fails ``make formal``. ``formal/README.rst`` has the details.
   * - Grant bound with refunded grants
     - Specification gap
     - The grant bound of *Channel sharing* holds only while no other host's
       grant is refunded. A head cancelled on a hazard or for lack of a tracker
       and then granted again adds a cycle to the wait of host h, as a table
       read charged to h does, and the formal proof assumes no refunds. The
       bound should count those cycles.
   * - A request in the cycle of its tag's response
     - Specification gap
     - *Tags* does not say whether a request that reuses a tag in the cycle
       in which that tag's response is sent is accepted. The block accepts it,
       and the formal harness of the host ports follows the block.
   * - Line and branch coverage
     - Not measured on the current design
     - ``make coverage`` runs in CI, but no run over the current design has
       finished. The one full run was started on a shared machine that had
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
       ``host.all_tags_outstanding`` is hit by no test, so the target fails
       until one does.
   * - Reads past the end of an array
     - Elaboration warning
     - ``make elab`` passes, but warns on both builds that a read can pass
       the end of two flop RAMs, because their depths are not powers of two:
       the 80-word write-data buffer of each host port (``u_wdb`` of
       ``rtl/gx_host_ingress.sv``) and the 224-word RAMs of each channel's
       trackers (``rtl/gx_chan_tracker.sv``). The RAM wrapper asserts in
       simulation that every enabled read and write address lies below its
       depth, so a caller that presented such an address fails its test, but
       a netlist would read any value there. The removal index of the
       hot-page tracker is only as wide as the hosts of the build, and the
       small build no longer warns on it.
   * - Mutant M06
     - Waived
     - M06 (``rtl/gx_csr.sv``) cannot change the outputs, and its equivalence
       was proved before the histogram readout and the policy registers were
       added. The check of the larger control block now runs out of its 600 s
       budget, so the row is waived instead of proved.
   * - Mutant M33
     - Survivor, not proved
     - M33 (``rtl/gx_hot_table.sv``) breaks a tie of the candidate sort on a
       lower or equal index instead of a lower one. The two forms differ only
       at the place of the target entry itself, when its estimate equals the
       new one, and both then leave the entry where it was. While the order
       stays sorted, which its assertions check, no test can kill it. The
       equivalence check of ``gx_hot_table`` ran out of its 600 s budget at
       64 candidates and also at the two of the proof build, since it would
       need the sort order as an invariant. Both waivers are taken, so
       ``make mutants`` fails on this row.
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
   * - Directed tests of two pipeline model counterexamples
     - Test gap
     - The RTL masks ways with replays pending out of the victim choice and
       reserves write-back buffer room for every fill in the pipeline, but no
       directed test replays the model's counterexample traces, and no check
       shows that the unit tests reach those cases.
