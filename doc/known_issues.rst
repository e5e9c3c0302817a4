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
   * - Hot-page tracker, cold scanner, automatic promotion and demotion
     - Not built
     - Scheduled after the migration engine. Migrations start only from the
       ``PIN`` and ``DEMOTE`` commands, and the histogram readout is absent.
   * - Demotion after a quota cut
     - Not built, failing test
     - ``gx_top_corners_large`` and ``gx_top_corners_small`` cut a host's cap
       below its near occupancy and expect the host to be demoted down to its
       cap. The policy engine accepts the cut but does not demote, because it
       has no demotion candidates until the cold scanner exists. The tests stay
       in ``dv/tests.list`` marked as known issues.
   * - Isolation and Zipf targets
     - Not measured
     - No test measures the victims' bandwidth and latency under an aggressor,
       the class share over 4,096-cycle windows at the top level, or the share
       of reads served from near after eight epochs. The class share is checked
       over every window in the channel's unit test only.
   * - Copy rate
     - Observation
     - In ``gx_top_commands_large``, 64 pins with eight commands queued took
       about 70,000 cycles, about 1,100 cycles a page. No target binds this
       figure directly, but the Zipf target needs faster copies.
   * - Coverage, formal proofs
     - Not built
     - These join CI once every unit runs at the top level.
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
