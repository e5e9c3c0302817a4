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
   * - Copy rate above the default share
     - Feature not built, failing test
     - Copies do not yet draw trackers from the shared pool, so each channel
       keeps at most its 16 copy trackers busy, for reads and writes together.
       ``copy_rate_large`` moves pages from one far channel to near with 16
       commands in flight and measures 514.6 cycles per page at the
       default share (512 allowed) and 503.7 at 2048 (128 allowed).
       The copy buffer parts hold 64 and 24 lines and are not the limit. The
       test stays in ``dv/tests.list`` marked as a known issue.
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
     - Limitation
     - ``make synth`` meets the 2.5 ns clock at the slow corner by the
       synthesis estimate of the layout, with 6 ps to spare. The latest paths
       run from the lookup stage of a remap bank to the access-bit RAM of its
       store (6 ps), from the APB address to the read data register (156 ps)
       and from a channel's AR FIFO to its AXI port (339 ps). With the remap
       RAMs on single-port macros behind a write queue and with the rate
       tiers, it meets the clock with 50 ps to spare, and the latest paths run
       from a host's ingress queue to the page stage of its decoder (50 ps),
       from the control registers to the fault queues of the walkers (59 ps),
       from a channel's W FIFO to its AXI port (146 ps) and from the APB
       address to the read data register (183 ps). The build missed by 293 ps
       while every macro RAM wrapper registered a delayed write, a kept write
       and its output at the RAM's width, and by 4 ps without those registers
       until the line counts of the deferred-free queue were formed ahead of
       the spill and fill decisions. Nothing is placed or routed, hold is not
       timed, and ``make pnr`` is not built.
   * - Size of the large build
     - Observation
     - 2.44 million cells, 0.59 million of them registers, 604,000 um2 of
       which 255,000 um2 are 1,152 macros (200 single-port SRAMs and 952
       register files), by ``make synth``. With the single-port remap RAMs and
       the rate tiers, 2.43 million cells, 0.61 million registers and
       632,000 um2, of which 280,000 um2 are 768 macros (392 single-port SRAMs
       and 376 register files). By the rough count that synthesis prints while
       it runs, the reads of the per-host egress queues make almost half of the
       gates. The hot candidate tables and the accessed-bit arrays in flops are
       the other large parts.
   * - Reads of a word in the cycle of its write
     - Failing tests
     - ``gx_ram_1r1w`` asserts that no word is read in the cycle in which it is
       written (``a_no_read_of_write``), because the register-file macros
       leave such a read undefined. Two units still make such reads. Each row
       of the hot-page sketch reads the column written in that cycle, which
       fails ``tracker_large``, ``tracker_small`` and every top-level test.
       The tag, entry and access-bit RAMs of the remap store read the set
       written in that cycle, which fails ``gx_remap_tb``,
       ``gx_remap_large_tb`` and ``gx_remap_large_macro_tb``. Either unit must
       skip such a read and forward the written value, or move to single-port
       RAMs with a write queue. With the check turned off, the top-level
       ``main``, ``random`` and ``errors`` tests of both builds pass, and so do
       those of the large build and ``main`` of the small build on the macro
       models (``dv/macros/top.f``, ``dv/macros/top_small.f``).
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
