Implementation
==============

Synthesis by unit
-----------------

``make synth`` synthesizes the large build (``gx_top_large``) for the 2.5 ns
clock at the slow corner of ASAP7, with every RAM wrapper above 4,096 bits
built from the PDK's macros. Synthesis flattens the design, so the run works
out the share of each unit from the flat netlist afterwards and writes it to
``units.rpt`` beside the other reports. A register or macro counts for the unit
in its name. A gate counts for the deepest unit that holds every register,
macro and output port that it drives, so gates that feed two units count only
for the level above them. *Tools*, *Synthesis* gives the rule in full. The
report does not change the netlist: a run with it wrote the same netlist, byte
for byte, as a run without it.

Every figure of this section comes from ``make synth`` on the RTL of release
1.0 (tag ``v1.0``), with ``JOBS=2``. The run took 1,205 s of processor time and
7.9 GB at its peak.

Cells, registers and area
~~~~~~~~~~~~~~~~~~~~~~~~~

Each row adds up every instance of the unit. The area includes the macros, and
the share of area is that of the 372,176 um2 of standard cells outside the
macros. The remap bank row leaves out its walker, which has a row of its own.

.. list-table:: Large build by unit (``make synth``, release 1.0)
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Share of cells
     - Registers
     - Macros
     - Area (um2)
     - Macro area (um2)
     - Share of cell area
   * - Host ingress
     - 8
     - 41,075
     - 1.5%
     - 15,935
     - 144
     - 46,610
     - 39,627
     - 1.9%
   * - Decoder
     - 8
     - 77,169
     - 2.8%
     - 15,015
     - 0
     - 12,102
     - 0
     - 3.3%
   * - Host egress
     - 8
     - 176,432
     - 6.4%
     - 48,480
     - 128
     - 60,675
     - 35,224
     - 6.8%
   * - Remap bank
     - 4
     - 922,617
     - 33.6%
     - 226,594
     - 192
     - 312,808
     - 183,344
     - 34.8%
   * - Walker
     - 4
     - 111,013
     - 4.0%
     - 30,224
     - 96
     - 24,969
     - 7,912
     - 4.6%
   * - Channel
     - 4
     - 951,376
     - 34.6%
     - 172,577
     - 80
     - 141,471
     - 22,015
     - 32.1%
   * - Migration engine
     - 1
     - 36,254
     - 1.3%
     - 9,448
     - 200
     - 16,761
     - 11,287
     - 1.5%
   * - Epoch manager
     - 1
     - 41,117
     - 1.5%
     - 10,533
     - 0
     - 5,961
     - 0
     - 1.6%
   * - Hot tracker
     - 1
     - 256,814
     - 9.3%
     - 41,939
     - 64
     - 49,799
     - 17,612
     - 8.6%
   * - Cold scanner
     - 1
     - 23,223
     - 0.8%
     - 5,262
     - 0
     - 3,161
     - 0
     - 0.8%
   * - Policy engine
     - 1
     - 40,963
     - 1.5%
     - 8,726
     - 0
     - 5,757
     - 0
     - 1.5%
   * - CSR
     - 1
     - 44,402
     - 1.6%
     - 12,328
     - 0
     - 7,086
     - 0
     - 1.9%
   * - Top level and gates shared by units
     -
     - 26,728
     - 1.0%
     - 0
     - 0
     - 2,037
     - 0
     - 0.5%
   * - Total
     -
     - 2,749,183
     - 100%
     - 597,061
     - 904
     - 689,197
     - 317,021
     - 100%

Within the remap banks, the four remap stores hold 625,632 cells and 183,344 um2
of macros. Within the channels, the sub-queues hold 306,542 cells and the
trackers 245,295. Within the hot tracker, the candidate tables hold 179,949
cells. ``units.rpt`` gives every unit to three levels of instances.

Note that registers count by their names in the netlist, and synthesis keeps
one name for registers that it merges.

The host egress queues
~~~~~~~~~~~~~~~~~~~~~~

While the run is in its word-level step, synthesis prints a rough count
(note BASE-010) that puts 47% of the gates in a read of the egress response
queue. The count takes each of the 256 constant-index reads of the queue's
AND-OR head select as a read of its own, as the memories report does when it
lists the queue with 256 read ports. It does not hold for the netlist, in
which the eight egresses make 6.4% of the cells.

One egress synthesized alone (``make synth SYNTH_TOP=gx_host_egress``) has
22,963 cells, 6,065 registers and 7,588 um2, of which 4,403 um2 are its 16
read-return macros. The same unit with its head select written as one indexed
read of the queue, in a copy that was not kept, had 22,512 cells and 7,567 um2.
The select therefore costs about as much as a plain read, and the RTL was not
changed.

Arrays in flops
~~~~~~~~~~~~~~~

Synthesis refuses a memory of more than 4,096 bits in flops, so the memories
report lists none above that size. Its largest entries, at exactly 4,096 bits,
are the following. The RAM wrapper builds only arrays above 4,096 bits from
macros, so these stay in flops.

.. list-table:: Memories of 4,096 bits in flops (``make synth``, release 1.0)
   :header-rows: 1

   * - Array
     - Unit
     - Copies
     - Size
     - Reason
   * - Accessed bits of a way (``u_access_ram``)
     - Remap bank (store)
     - 32
     - 256 x 16
     - A way of 16 bits would fill only a quarter of a 64-bit register file.
   * - Line data of the walker's write-back buffer (``u_data_ram``)
     - Walker
     - 4
     - 8 x 512
     - Eight words would use a quarter of the depth of the shallowest
       register file (32 words).

Two arrays of more than 4,096 bits are held in plain registers and are not
inferred as memories. They were found by the register names of the netlist.

.. list-table:: Register arrays above 4,096 bits (``make synth``, release 1.0)
   :header-rows: 1

   * - Array
     - Unit
     - Bits
     - Reason
   * - Control registers (``regs``, with a configuration row per host)
     - CSR
     - 7,571
     - Every unit reads its fields in every cycle through its ``regs`` port.
   * - Cold candidate lists (``entry``, 16 entries of 33 bits per host)
     - Cold scanner
     - 4,224
     - Every scan result is compared with all entries of its host's list in
       one cycle, and the head of each list is picked every cycle over all
       of its counts.
