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
   * - Coverage, formal proofs and mutant runs
     - Not built
     - These join CI once every unit runs at the top level.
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
