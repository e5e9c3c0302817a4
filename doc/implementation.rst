Implementation
==============

The large build is synthesized and timed whole, and the layout build, which
keeps every unit and pipeline of the large build at small sizes, is placed and
routed and checked as a netlist. The make targets and the tools behind them
are listed in ``tools/README.rst``.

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

The figures of this section come from ``make synth`` on the RTL of commit
4d20f1a, except the two tables of arrays, which come from the run on the RTL
of release 1.1 (tag ``v1.1``). The run took about 5 minutes of wall time
beside the gate-level simulation. It met the 2.5 ns clock with 14 ps to spare
by the estimate of the layout (43 ps on release 1.1). The latest path runs
within a bank's lookup, from one bit of its address-stage operation register
to another (``u_lookup.address_op``), where on release 1.1 it ran from the
count of a host's ingress queue to the page stage of its decoder.

Cells, registers and area
~~~~~~~~~~~~~~~~~~~~~~~~~

Each row adds up every instance of the unit. The area includes the macros, and
the share of area is that of the 360,304 um2 of standard cells outside the
macros. The remap bank row leaves out its walker, which has a row of its own.

.. list-table:: Large build by unit (``make synth``, commit 4d20f1a)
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
     - 41,606
     - 1.5%
     - 15,935
     - 144
     - 46,639
     - 39,627
     - 1.9%
   * - Decoder
     - 8
     - 77,668
     - 2.9%
     - 15,015
     - 0
     - 12,142
     - 0
     - 3.4%
   * - Host egress
     - 8
     - 178,170
     - 6.6%
     - 48,480
     - 128
     - 60,737
     - 35,224
     - 7.1%
   * - Remap bank
     - 4
     - 905,909
     - 33.6%
     - 226,652
     - 192
     - 312,524
     - 183,344
     - 35.9%
   * - Walker
     - 4
     - 113,348
     - 4.2%
     - 30,224
     - 96
     - 25,096
     - 7,912
     - 4.8%
   * - Channel
     - 4
     - 893,803
     - 33.1%
     - 128,546
     - 144
     - 144,940
     - 39,627
     - 29.2%
   * - Migration engine
     - 1
     - 50,673
     - 1.9%
     - 14,206
     - 200
     - 19,049
     - 11,287
     - 2.2%
   * - Epoch manager
     - 1
     - 41,392
     - 1.5%
     - 10,535
     - 0
     - 5,987
     - 0
     - 1.7%
   * - Hot tracker
     - 1
     - 257,776
     - 9.6%
     - 41,939
     - 64
     - 49,872
     - 17,612
     - 9.0%
   * - Cold scanner
     - 1
     - 23,099
     - 0.9%
     - 5,262
     - 0
     - 3,136
     - 0
     - 0.9%
   * - Policy engine
     - 1
     - 40,599
     - 1.5%
     - 8,598
     - 0
     - 5,683
     - 0
     - 1.6%
   * - CSR
     - 1
     - 44,750
     - 1.7%
     - 12,338
     - 0
     - 7,128
     - 0
     - 2.0%
   * - Top level and gates shared by units
     -
     - 29,237
     - 1.1%
     - 0
     - 0
     - 2,005
     - 0
     - 0.6%
   * - Total
     -
     - 2,698,030
     - 100.0%
     - 557,730
     - 968
     - 694,937
     - 334,633
     - 100.0%

Within the remap banks, the four remap stores hold 607,472 cells and 183,344 um2
of macros. Within the channels, the sub-queues hold 244,570 cells, 34,176
registers and 64 macros, and the trackers 243,079 cells. Within the hot
tracker, the candidate tables hold 180,998 cells. ``units.rpt`` gives every
unit to three levels of instances.

Note that registers count by their names in the netlist, and synthesis keeps
one name for registers that it merges.

The host egress queues
~~~~~~~~~~~~~~~~~~~~~~

While the run is in its word-level step, synthesis prints a rough count that
puts 48% of the gates in a read of the egress response queue (47% in release
1.0). The count takes each of the 256 constant-index reads of the queue's
AND-OR head select as a read of its own, as the memories report does when it
lists the queue with 256 read ports. It does not hold for the netlist, in
which the eight egresses make 6.6% of the cells (6.4% in release 1.0).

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

.. list-table:: Memories of 4,096 bits in flops (``make synth``, release 1.1)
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

.. list-table:: Register arrays above 4,096 bits (``make synth``, release 1.1)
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

Sub-queue storage
~~~~~~~~~~~~~~~~~

Before release 1.1 the channels kept the bodies of their translated
sub-queues in flops. A ``make synth`` run on the RTL of this version before
that change, with sub-queues of 14 entries, counted 2,930,513 cells and met
the clock with 33 ps to spare. The bodies now sit in two-port RAMs, one pair
per channel and bank (*Translated sub-queues* in the microarchitecture), and
the table compares the two runs.

.. list-table:: Large build before and after the sub-queue RAMs (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells before
     - Registers before
     - Area um2 before
     - Cells after
     - Registers after
     - Area um2 after
   * - Whole block
     - 2,930,513
     - 654,495
     - 717,886
     - 2,685,940
     - 555,273
     - 692,915
   * - Channels
     - 1,147,585
     - 227,809
     - 169,629
     - 888,186
     - 128,545
     - 144,207
   * - Translated sub-queues
     - 502,163
     - 133,440
     - not recorded
     - 245,060
     - 34,176
     - 45,202, of which 17,612 in 64 macros

Of the earlier run only these rows and the migration engine (43,486 cells)
were recorded. The migration engine, whose request rule changed in between,
has 43,620 cells after.

Layout
------

The large build has 2.75 million cells after synthesis, too many for the
layout flow, so ``make pnr`` lays out the layout build (``gx_top_layout``,
``GX_CFG_LAYOUT``) instead. It keeps every unit and pipeline of the large
build, with two hosts, one near and one far channel, four remap banks of four
ways and small queue depths, and its remap entries and data buffers sit on the
same kinds of RAM macro. ``make pnr`` synthesizes ``syn/gx_top_layout.f`` under
``syn/gx_top.sdc``, then runs the stock OpenROAD-flow-scripts flow on ASAP7
with the router, the settings of ``syn/config.mk`` and the same constraints, at
the WC (slow) and BC (fast) corners. You run it outside CI with
``make pnr JOBS=4``.

The run ends with ``syn/check_layout.py``, which reads the flow's reports and
fails on negative setup or hold slack at either corner, an unrouted net, a DRC
violation left by the router, a port without a minimum or a maximum delay in
the routed constraints, a port delay that does not count from the reference
register, a timing exception left in them, or a missing report, result or
unparsed line. ``make pnr-check`` runs it again on the last run.

The table gives the four runs of ``make pnr``. The first ran on an earlier
RTL with the ports timed against a virtual clock, the second on a later RTL
with the constraints described below, the third on the RTL of release 1.1
(tag ``v1.1``) and the fourth on the RTL of commit 4d20f1a, which repairs
four defects of release 1.1 and gives the layout build the free-list sizes
of the other builds, with the same constraints. The last two runs shared the
machine with the synthesis of the large build and other simulations.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Figure
     - First run (earlier RTL)
     - Second run (later RTL)
     - Release 1.1
     - Commit 4d20f1a
   * - Cells after synthesis
     - 412,244 (120,705 registers) and 474 RAM macros, 92,092 um2
     - 439,462 (124,173 registers) and 474 RAM macros, 95,126 um2
     - 461,857 (128,051 registers) and 474 RAM macros, 97,960 um2
     - 500,189 (138,572 registers) and 474 RAM macros, 103,675 um2
   * - Cells after layout
     - 521,203, with 75,572 repair buffers and 6,915 clock buffers, and
       the 474 macros
     - 515,076, with 41,877 repair buffers, 26,933 repair inverters and
       5,252 clock buffers, and the 474 macros
     - 545,221 and the 474 macros, with 7,144 hold buffers
     - 584,916 and the 474 macros, with 8,630 hold buffers
   * - Core
     - 465 um by 465 um die, 50% of the core used (106,292 um2)
     - 472 um by 472 um die, 49% of the core used (106,333 um2)
     - 478 um by 478 um die, 49% of the core used (110,023 um2)
     - 492 um by 492 um die, 49% of the core used (115,892 um2)
   * - Worst setup slack
     - 307.3 ps at WC, 1,001.0 ps at BC
     - 377.5 ps at WC, 1,291.8 ps at BC
     - 275.3 ps at WC, 1,231.3 ps at BC
     - 335.0 ps at WC, 1,238.5 ps at BC
   * - Worst hold slack
     - 36.8 ps at WC, -14.0 ps at BC (89 endpoints), missed
     - 27.7 ps at WC, 9.0 ps at BC, met
     - 34.9 ps at WC, 17.4 ps at BC, met
     - 28.9 ps at WC, 10.3 ps at BC, met
   * - Routing
     - all 538,095 nets routed, no DRC violation
     - all 532,434 nets routed, no DRC violation
     - all 562,389 nets routed, no DRC violation
     - all 602,265 nets routed, no DRC violation
   * - Run time on four cores
     - 77 minutes (synthesis 4, layout flow 73, of which routing 42)
     - 67 minutes (synthesis 5, layout flow 62, of which routing 14),
       peak 7.1 GB
     - 38 minutes (synthesis 5, layout flow 33, of which routing 5),
       peak 7.8 GB
     - 20 minutes (synthesis 1, layout flow 19, of which routing 2),
       peak 7.9 GB

Every input has a minimum delay of 50 ps and a maximum of 500 ps, and every
output a minimum of -20 ps and a maximum of 500 ps. The registers outside the
ports sit behind a clock tree like the block's own, so the delays count from
the arrival of ``clk`` at one register of the block
(``u_top.u_csr.init_start``), given as ``-reference_pin`` in
``syn/gx_top.sdc``. The timer propagates that arrival at each corner, so
hold at BC is checked against the BC tree and setup at WC against the WC tree.
The first run used a virtual clock instead, whose source latency the router
kept at the arrival of the tree. That latency is one range for both corners
(275 ps to 576 ps there), so output hold at BC was checked against the WC
arrival while the data left at the BC arrival of about 245 ps, and every
output path was padded with some 200 ps of hold buffers.

The flow repairs hold after the clock tree and after global routing, on
estimated wires. In the second run these repairs found 36 and 214 endpoints
short and inserted 202 and 6,298 hold buffers. After detailed routing, the
router checks hold again on extracted wires and repairs in at most two rounds
that aim for 5 ps of slack (``tools/README.rst``, *Place and route*). That
step touches only the endpoints that extraction finds short. In the second run
it found 8.8 ps of hold slack and changed nothing. A margin on every endpoint
instead (50 ps, tried on the first run) had added about 100,000 buffers and
exhausted the machine's memory in routing.

Synthesis and the layout steps up to placement leave the reset pins untimed,
because the reset net has no buffer tree before placement. The flow adds that
exception after reading the constraints (``syn/reset_untimed.tcl``) and takes
it back before the clock tree is built (``syn/reset_timed.tcl``), so recovery
and removal are repaired from then on and reported at both corners.

The routed netlist, its constraints and its DEF are left in
``build/pnr/final/`` (``gx_top_layout.v``, ``.sdc`` and ``.def``), and the
per-corner figures in ``build/pnr/reports/asap7/gx_top_layout/base/6_layout.rpt``.
``make equiv-synth`` proves the synthesized netlist equal to the RTL, and
``make equiv-routed`` proves the routed netlist equal, register by register,
to the synthesized netlist that the router started from, after checking that
it is the netlist of ``make equiv-synth`` byte for byte. Together they prove
the routed netlist equal to the RTL (see the verification plan, *Gate-level
checks*). The flow's KLayout DRC and LVS steps were not run on the GDS.


Release history
---------------

Repairs after release 1.1
~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of commit 4d20f1a holds release 1.1 with four repairs: the free-list
sizes that the configuration check accepts now all spill to near memory, and
the layout build has those of the other builds, so freed frames come back in
every build; relocks and fills from a finished write-back buffer entry no
longer wait for a free entry; a host without a reservation borrows a tracker
when the reservations take the whole pool; and every fault that a channel or
the epoch manager drops is counted in ``FAULT_LOST``. The head holds that RTL
unchanged. ``make synth``, ``make pnr``, ``make gate-synth``,
``make gate-sim``, ``make gate-reset``, ``make equiv-synth`` and
``make equiv-routed`` ran on it, and their figures are the ones in the README
and in the last column of the layout table above. ``bash .ci/run`` passed on
commit 99c1b28, which holds the same RTL. ``make perf`` ran the full-length
isolation test on it. The full-size Zipf runs of ``make perf`` were not run
on it, and their figures come from the RTL before the repairs.

Release 1.1
~~~~~~~~~~~

Version 1.1 (tag ``v1.1``) holds the features of release 1.0, with the
translated sub-queue bodies on two-port RAMs, migration slots served in the
order of their allocation, a copy buffer sized to the largest share, a
request that finds every slot held waiting for a draining slot, and the units
of release 1.0 split along their own boundaries. Every sign-off figure of this
chapter comes from its RTL: ``make synth`` of the large build, ``make pnr``
of the layout build, ``make gate-synth``, ``make gate-sim``,
``make gate-reset`` and ``make equiv-synth``, all on one commit, whose RTL
and file lists are those of the tag. ``make equiv-routed`` proved the routed
netlist of that run equal to its synthesized netlist on a later commit
(branch ``release-1.1-signoff``), which holds the same RTL and changes only
the proof's method. ``make perf`` ran
the full-length isolation test on it, and ``bash .ci/run`` passed on it.
The missed targets (the copy rate at a share of 2,048 in the large build,
the grant gap of the small build after one host ran alone, the victim latency
of the 20,000-cycle isolation test and the Zipf target at full size) are
listed with their best figures in ``doc/known_issues.rst``.

Release 1.0
~~~~~~~~~~~

Version 1.0 (tag ``v1.0``) contains every feature of the README in the large and
small builds, and the reduced layout build. For this version ``bash .ci/run``
ran lint, elaboration, ``make test`` (83 tests, five of them listed known
issues), ``make mutants`` and ``make mutant-proofs`` (40 rows), ``make formal``
(22 tasks) and ``make coverage``, and passed. Outside CI, ``make perf`` ran
the full-length isolation test on this version, and ``make synth`` ran on the
version just before the sub-queues went back to 8 entries. ``make pnr``,
``make equiv-routed``, ``make gate-sim`` and ``make gate-reset`` ran on an
earlier RTL, before the last changes to the walker, the sub-queue credits,
the remap store and the policy engine, and passed there. The targets that are
missed, the victim latency of the 20,000-cycle isolation test, the Zipf target
at full size, the copy rate at a share of 2,048 and the grant gap of the small
build, are listed with their best figures in ``doc/known_issues.rst``, which
holds no known data corruption or hang of this version.


Proofs and gate-level checks of release 1.0
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The formal proofs (``make formal``) prove at the proof size that no frame is
reused while a request translated to it is in flight (epoch manager and free
stacks, unbounded), that a backlogged host is granted within the stated bound
(channel WDRR, rate tiers and share limiter, unbounded, for two hosts, weights
below 4 and small burst and window settings at three shares, and, with
``make formal-bank``, the bank arbiter, unbounded, for two hosts with weights,
burst and window below 3), that a host
port, in both its free-list and its per-tag version, sends no wrong or extra
response (unbounded, four tags) and answers every
request with its tag within 15 cycles (unbounded, two tags, when the bank side,
the memory and the host each wait at most 2 cycles), and, bounded, that reads
after a commit return the last write (migration engine, depth 24).
``formal/README.rst`` lists what each proof covers and assumes.

The protocol models (``make model``) check the migration protocol and the remap
bank pipeline at small sizes, and ``model/README.rst`` gives their state counts
and what they leave out. The 40 deliberate test bugs of ``make mutants`` are
drawn over every unit and explained in ``dv/mutants/README.rst``. CI runs every
row, and every one is killed by its test or proved equivalent
(``make mutant-proofs``), except two waived rows listed in
``dv/mutants/waivers.tsv``.

The layout build (``gx_top_layout``), which is taken through layout, is also
checked as a netlist, outside CI. ``make gate-sim`` runs the ``main`` test on
the synthesized netlist with the kit's cell models, and it passes with the same
output as on the RTL, cycle for cycle. ``make gate-reset`` starts the netlist
with every register unknown, and every control output is known from the first
cycle after reset. ``make equiv-synth`` proves the synthesized netlist equal
to the RTL with the equivalence checker, and ``make equiv-routed`` does the
same for the routed netlist of ``make pnr``. Both proofs passed on the earlier
RTL, and each needs 10 to 13 GB of memory. On the later RTL of the second layout the netlist
tests and the routed proof pass, and the proof of the synthesized netlist has
not been run. ``doc/verification_plan.rst``
(*Gate-level checks*) gives the results, and ``tools/README.rst`` the tools.

