Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. A second review of the
plan added cases R1 to R4. The review of the later changes is given in its
own section. Each row gives the failing case, its severity, the
fix, and the test or run that covers it. A test named with ``*`` runs on both
builds. *Open* marks a fix that is not built or a target that is not measured
yet.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A dirty table line is evicted and its write-back waits. The owner misses
       on the same line, and the table read overtakes the write-back, because
       AXI does not order a read behind a write. The stale entry sends reads
       to a frame that is later reused. Free-list lines fail the same way.
     - High
     - Dirty victims stay in a write-back buffer until their write response,
       and a table read that matches is served from the buffer. The same holds
       for list lines. The scanner's uncached fetch holds an MSHR until its
       write-back is buffered.
     - ``gx_top_review_large``, ``gx_top_review_small``, ``gx_remap_tb``
   * - 2
     - An aggressor's misses keep the table class at its share. With table
       traffic always ahead of copies, a victim's copy never issues, its held
       write blocks its queue and its epoch never drains.
     - High
     - Table and copy traffic alternate inside the class, copies with a held
       write go first, and table reads are charged to the host that missed.
     - ``gx_top_review_large``, ``gx_top_review_small``
   * - 3
     - A write to a copied line needs two translated-queue entries and a copy
       token needs one, but admission reserved one. With the owner's queue
       full and its credits withheld, the translation stage can neither append
       nor refuse, and the bank stops for every host.
     - High
     - A write reserves two entries and returns one if it is not split. The
       migration engine takes an entry credit before each token. A per-host
       limit caps the slots in use.
     - ``gx_top_review_large``, ``gx_top_review_small``
   * - 4
     - A table write-back fails and the line leaves the cache. The next miss
       reads the stale entry and the host gets old data with an OKAY response.
     - High
     - The line is put back in its way, locked and never evicted. Fatal status
       and interrupt. No new migration starts, running ones finish or abort,
       host traffic continues.
     - ``gx_top_errors_large``, ``gx_top_errors_small``, ``gx_remap_tb``
   * - 5
     - A reset in mid-traffic with R and B beats outstanding. Logic in reset
       accepts them, and after reset a late response completes a new tracker
       with the same ID.
     - High
     - ``r_ready`` and ``b_ready`` stay low in reset. The memory subordinates
       and host link controllers are reset with the block. An assertion checks
       that no response arrives for an unallocated tracker.
     - ``gx_top_reset_large``, ``gx_top_reset_small``, ``gx_chan_tb``
   * - 6
     - The translation stage uses an entry read two cycles earlier. A write
       that read its entry before the commit of its page goes to the old frame
       only, and its access-bit update writes the stale entry over the commit.
     - High
     - Every line change is made at the translation stage and forwarded to
       younger operations on the same set, which redo their way select. Access
       bits are written with a bit mask.
     - ``gx_top_review_*``, ``gx_top_random_*``, ``gx_remap_tb``, rumur bank pipeline model
   * - 7
     - A host at its MSHR quota parks a write to line X. Another operation
       fills X, and a later read of the same host hits and returns data from
       before its own write.
     - High
     - While a host has a parked miss in a bank, its later lookups in that
       bank park behind it.
     - ``gx_top_review_large``, ``gx_top_review_small``, ``gx_remap_tb``
   * - 8
     - An aggressor missing most of the time fills the table share, and fills
       and replays take bank slots ahead of the round robin, so victims lose
       bank and near-channel capacity.
     - High
     - Banks arbitrate by weighted round robin, a fill or replay counts as a
       grant of the host that missed, and table reads are charged to that
       host on the near channel. The class limiter paces issue.
     - ``gx_top_isolation_large``: victims keep 94 to 98% of their demand and
       of their near-channel reads, and the class share holds. Their latency
       rises 21 to 27%, above the 15% target (see known issues).
   * - 9
     - At a short epoch and a one-eighth share, eight epochs carry too few
       promotions for the Zipf target.
     - High
     - The epoch period defaults to 2^22 cycles and is programmable. The
       deferred-free queue keeps its body in near memory.
     - ``gx_top_dfq_*`` (spill and refill). The Zipf target is not measured yet
   * - 10
     - The promotion threshold counts a whole epoch while current counts start
       at zero, so nothing qualifies until late in each epoch.
     - Medium
     - A candidate qualifies when its count, scaled to the elapsed part of the
       epoch, reaches the threshold.
     - ``gx_tiering_tb`` checks qualification early and late in the epoch
       against its model, and ``gx_top_tiering_large`` promotes during the
       epoch
   * - 11
     - With the bank taken from the low table-line bits, consecutive hot pages
       load one bank and cap translation.
     - Medium
     - The bank is the XOR of table-line bits [1:0], [3:2] and [5:4].
     - ``gx_top_throughput_large``: 4.00 translations per cycle on hits spread
       over the four banks
   * - 12
     - A pool larger than the far frame count maps two pages to one far frame
       at table-init.
     - Medium
     - Table-init refuses a pool larger than the far frame count.
     - ``gx_top_regs_large``, ``gx_top_regs_small``
   * - 13
     - A host that withholds response credits keeps its translated requests
       from issuing, and the oldest epoch never drains.
     - Medium
     - Epoch counts end at memory completion. A response held past the credit
       timeout logs a fault and raises the interrupt.
     - ``gx_top_flush_large``, ``gx_top_flush_small``
   * - 14
     - A pin passes its check while an install of the same page waits, and the
       pinned page then migrates.
     - Medium
     - Only the policy engine sends migration requests, and a pin of a page
       with a requested or running migration waits for its end.
     - ``gx_top_review_*``, ``gx_control_tb``
   * - R1
     - Two writes of one host to one line issue with different AXI IDs, and
       memory applies them in reverse order. Mirrored copies can also differ.
     - High
     - A head is not issued while an older access of the same host to the same
       line is outstanding on the channel, unless both are reads.
     - ``gx_top_review_*``, ``gx_top_random_*``, ``gx_chan_tb``, rumur migration model
   * - R2
     - Two write-backs of one table line are in flight together and the older
       lands last, undoing a commit. List lines fail the same way.
     - High
     - At most one write of a table or list line is in flight. A newer one
       waits in the buffer, and reads are served from the newest copy.
     - ``gx_top_review_*``, ``gx_remap_tb``, ``epoch_large``, rumur bank pipeline model
   * - R3
     - After an abort, the destination frame is freed while a copy of the
       aborted page is still queued. The frame is reused and the late copy
       overwrites the new page.
     - High
     - An abort cancels the tokens and copies not yet issued and waits for
       every issued copy access before the destination frame is freed.
     - ``gx_top_review_*``, ``migrate_large``, rumur migration model
   * - R4
     - A host that returns response credits slowly holds channel trackers,
       because trackers are freed when responses are sent. Its translated
       requests cannot issue, the epoch advance stalls and promotion stops for
       every host, and the credit timer never fires.
     - High
     - Every read reserves an entry in its host's read-return buffer before it
       is translated, and the tracker is freed when the data moves there.
     - ``gx_top_review_*``, ``gx_top_flush_*``

Changes after the first integration
-----------------------------------

Three changes followed the first measurements of the integrated block:
guaranteed-rate host arbitration in the banks and the channels, the remap
arrays on single-port SRAM macros behind a write queue, and a copy buffer
sized to the class share. Their plan was reviewed first (rows 15 to 19), and
then their specification before the RTL was written (rows C1 to C12).

.. list-table:: Review findings on the changes
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - A victim asking for exactly its share sees random excess over its rate.
       With a rate counter capped above and unbounded below, a few hundred
       excess requests push it into the lower tier for good, where it
       alternates with the aggressor as under plain round robin.
     - High
     - The counter is bounded at both ends, and a host also counts as within
       its rate while its queue at that arbiter has emptied within the last
       RATE_WINDOW cycles.
     - ``gx_rate_tier_tb`` (a host at its share under random arrivals),
       ``gx_top_isolation_large`` (tier residency per victim)
   * - 16
     - Copies of the aggressor's pages, its table reads and its write bubbles
       go ahead of both tiers and are charged to nobody, so the tiers share out
       only what is left. Victims' misses wait behind the aggressor's table
       reads in an in-order class queue.
     - High
     - Copies are charged to the page's owner on both channels and table reads
       to the host that missed. A bubble is charged to the host whose operation
       causes it. The class keeps table reads in one queue per host and picks
       among them by the two tiers, and the walker offers only the table reads
       of hosts whose class queue has room, so a read refused at the class
       does not hold back another host's.
     - ``gx_top_isolation_large``, ``gx_top_table_backlog_*``, ``gx_remap_tb``
   * - 17
     - A host that ran alone at full rate drives its counter far negative and
       then waits about as long as it ran once other hosts arrive, longer than
       three epochs. A weight of 0 does the same.
     - High
     - The counter has a floor of minus RATE_BURST times the weight sum, an
       enabled host has a weight of at least 1, and the grant bound states the
       floor term.
     - ``wdrr-share*`` proofs, ``gx_rate_tier_tb``, ``gx_top_alone_then_all_*``
   * - 18
     - Lowering the share right after copies filled a higher share puts more
       class transfers into the window across the change than either share
       allows.
     - Medium
     - A window that contains a change is bounded by the larger share, in the
       limiter, the testbench's checker and the reference model.
     - ``share_limiter``, ``gx_top_share_change_*``
   * - 19
     - One single-port copy buffer cannot take one line in and give one line
       out per cycle, so copies reach only a quarter of the share the buffer
       was sized for.
     - Medium
     - The copy buffer is split per source channel, on two single-port RAMs per
       part.
     - ``migrate_large``, ``migrate_small``, ``copy_rate_large``
   * - C1
     - Copies of lines with a held write go ahead of all class traffic. An
       aggressor that writes to every line of its pages while they are demoted
       keeps about 21 held-write copies in flight, fills every class read slot
       of a near channel and stops the victims' table reads there for as long
       as the demotions last.
     - High
     - The class picks the host of its next charged read by the two tiers,
       over that host's table reads and the copy reads of its pages. A
       held-write copy goes first only within its own host's pick.
     - ``gx_chan_tb`` (assertion ``a_host_tier_first``), *Open* for a
       top-level run of the case
   * - C2
     - The rule that kept two fills of one set out of the read and way-select
       stages together was dropped. The second fill picks its way in the cycle
       in which the first updates the replacement bits, evicts the line just
       filled while it has replays pending, and the replays wait forever.
     - High
     - A fill or relock waits while a fill or relock of its set is in cycle 5,
       6 or 7, and the victim choice also skips ways with replays pending. The
       bank cycle model checks back-to-back fills with the way being filled
       counted as pinned.
     - ``gx_remap_tb`` (fills of one set, replays pinned), rumur bank pipeline
       model
   * - C3
     - A class transfer or write bubble that is charged to a host is also
       taken out of the offered cycles, so the charge never raises another
       host's share. Two backlogged hosts of weight 1, one with its page
       copied, split the channel as if nothing were charged.
     - Medium
     - A charged class transfer or bubble leaves its cycle offered, so every
       host gains in it and the charge takes the place of a grant.
     - ``gx_rate_tier_tb`` for the counters, *Open* for the two-host channel
       case
   * - C4
     - The bank arbiters keep the same counters, but T(h) counts only class
       cycles. Their unoffered cycles are not bounded by the class share.
     - Medium
     - Write bubbles are charged as a second grant and stay offered, so only
       scanner visits are unoffered at a bank. *Open*: no bound is stated
       for the bank arbiters.
     - *Open*
   * - C5
     - If a cancelled grant returns its deficit round robin credit, a host at
       its tracker maximum is granted, cancelled and refunded every cycle, and
       another host waits for the whole round trip of the first host's reads.
     - Medium
     - A cancelled grant keeps its turn. Only its rate charge is returned.
       A host in debt is granted when no eligible host has credit, so that
       cancelled grants never leave the channel idle.
     - ``wdrr-share*`` proofs, in which any grant may be refunded
   * - C6
     - A response dropped by a flush never frees its tag, so a request that
       reuses the tag after the flush is dropped as ``TAG_BUSY``. The tag rule
       also contradicted itself on the cycle in which a tag is free.
     - Medium
     - A tag is outstanding up to, not including, the cycle in which its
       response is sent or dropped, and every tag of a port is free while its
       ``flush_done`` is high (*Host ports*).
     - ``gx_top_tags_*`` (reuse in the cycle of the response). *Open*: no test
       reuses a tag after a flush.
   * - C7
     - The hot-page sketch reads a counter in the cycle in which the same
       column is written, which the RAM rule forbids and the wrapper asserts.
     - Medium
     - The sketch skips the read of a row at the column written in that cycle
       and takes the forwarded count.
     - ``tracker_large``, ``tracker_small`` (one page touched every cycle)
   * - C8
     - Copies above the default share draw trackers from the host pool. When
       every host reserves its part of the pool with ``HOST_TRACKER_MIN``, a
       far source at a share of 2048 needs about 61 read trackers but has only
       the class's own, so the share alone does not set the copy rate.
     - Medium
     - The copy rate is stated as the smaller of the share and the copy
       trackers a channel holds over its round trip (*Migration* in the
       interface specification). Copies above the class trackers take pool
       trackers within the hosts' reservations (*Channel* in the
       microarchitecture).
     - ``gx_chan_pool_tb``, ``copy_rate_large``
   * - C9
     - Copy buffer parts on two single-port RAMs interleaved by line number.
       Reads return out of order, so two lines of one RAM can arrive and
       leave in one cycle. The release point of a line was not stated, and the
       page time ``64 * 4096 / CLASS_SHARE`` is too short above 2048.
     - Low
     - A line arrives in the emptier RAM and leaves from the other, so a
       write never meets a read. A line is released when it is read into the
       output stage, at most two lines wait for the port. The page time uses
       ``min(CLASS_SHARE, 2048)``.
     - ``migrate_large``, ``migrate_small`` (out-of-order reads, open ports,
       stalled writes), ``copy_rate_large``
   * - C10
     - An accessed-bit change made by the translation stage in the cycle in
       which a younger operation reads the same set is not forwarded. A fill
       then writes back its victim without the bit, and the scanner sees a used
       page as cold.
     - Medium
     - When the translation stage writes the accessed bits of a way and set
       that cycle 5 reads, that way's read is skipped and the bits of the new
       line are taken.
     - ``gx_remap_tb`` (fill beside an access), rumur bank pipeline model
   * - C11a
     - The share s in T(h) is undefined when ``CLASS_SHARE`` changes. A raise
       at the start of an interval lengthens the wait past T(h).
     - Low
     - s is the largest share in force in the interval and the 4,096 cycles
       before it. The limiter's window across a cut is a separate item.
     - Specification only
   * - C11b
     - After a cut of ``CLASS_SHARE`` from 2048 to 512, the window around the
       cut may hold the old share's transfers and then the new share's, 1,280
       in all, above the 512 that a check of the programmed share expects.
     - Low
     - After a cut the class issues nothing while the trailing window holds as
       many transfers as the new share. The limiter counts transfers in
       buckets of 256 cycles, whose sum covers the window.
     - ``share_limiter``

   * - C12
     - ``RATE_BURST`` and ``RATE_WINDOW`` were not in the register map. A burst
       of 0 caps the counter below W, so a backlogged host facing one that
       empties its queue every 64 cycles is served about once in 64 cycles.
       The enabled hosts and the quantum were undefined.
     - Low
     - Both registers are in the map. A burst of 0 acts as 1. W sums the
       quanta of every host port of the build, and the quantum is the weight,
       or 1 for a weight of 0.
     - ``gx_top_regs_*``, ``gx_rate_tier_tb``

Host ports with 256 tags
------------------------

The host port buffers were changed so that a host can have all 256 tags
outstanding (*Host port buffers* in the microarchitecture). The change was
reviewed before its RTL was written (rows H1 and H2).

.. list-table:: Review findings on the host port buffers
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The proof of one response per request builds the host port with the
       proof configuration, whose 2 write-data and 4 read-return entries take
       the free-list rows. The large and small builds take the rows of the
       tag. A fault placed only in the per-tag rows (a read-return row taken
       from the wrong field) passes every host-port proof task.
     - Medium
     - The host-port tasks also run on the proof configuration with 256
       write-data and read-return entries, so both versions are proved.
     - ``frontend-tagsafe``, ``frontend-taglive``, ``frontend-tagbmc``,
       ``frontend-tagbound``, ``frontend-tagcover``, ``frontend-tagboundcover``,
       ``gx_frontend_tb``
   * - H2
     - The layout build, with 8 write-data and 16 read-return entries, takes
       the free-list rows, so its layout and the checks of the routed netlist
       never see the per-tag buffers that the large and small builds use.
     - Low
     - None in the layout build, whose sizes stay reduced. The specification
       says which version each build contains, and the per-tag units are
       timed by synthesis alone.
     - ``make synth SYNTH_TOP=gx_host_ingress``, ``make synth
       SYNTH_TOP=gx_host_egress``

Remap bank changes for victim latency
-------------------------------------

The write queue that drains into free cycles and the fills that translate the
request waiting on them were reviewed as a specification, with the bank
pipeline model, before their RTL was written.

.. list-table:: Review findings on the remap bank changes
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A page migrates and its line 9 is copying. Its table line is not
       cached, and the owner writes line 9, which allocates an MSHR as its only
       waiter. If the fill that carries the write matched the migration slot
       and the token bypass on the fill's own page and line, the write would
       go to the source alone, after the copy had read it, and a read after
       the commit would return the old data.
     - High
     - At its grant the fill takes the request's kind, page, line, tag and
       write-data index, and the request passes the slot match, the token
       bypass, the pair and held halves, the epoch tag and the far touch as a
       hit of its page.
     - ``gx_remap_tb`` (fill under a copy, with the token translated in the
       cycle before)
   * - B2
     - A fill that carries its request is charged three at its grant, but
       whether it installs is known only at the translation stage. A fill in
       a set whose ways are all pinned or locked then paid three for nothing,
       which the charge rule did not state.
     - Medium
     - One of the three grants is returned through the refund of the rate
       counters when the fill installs nothing.
     - ``gx_remap_tb`` (charge of every fill with its request, refund
       exactly when it installs nothing, in a locked set)
   * - B3
     - With ``RATE_BURST`` 0 or 1 the counter limit is W, so a charge of three
       from a counter at W passes the floor and one grant of the charge is
       lost. An aggressor that always misses then pays 24 instead of 32 per
       miss and takes about 4/3 of its share of the bank.
     - Low
     - At the bank arbiters a ``RATE_BURST`` below 2 acts as 2.
     - ``gx_remap_tb``, ``gx_remap_large_tb`` (counter limit at bursts 0 to
       3)
   * - B4
     - A host left out of the arbitration while the queue lacked room lost
       the rest of its weighted turn, because the weighted round robin starts
       a new turn on a grant away from its pointer. Under miss-heavy load
       weighted hosts got less than their weight.
     - Low
     - The weighted round robin still sees the held host. When it picks one,
       a plain round robin grants another host within the tiers, and the
       weighted round robin keeps its pointer and turn.
     - ``gx_remap_tb`` (turn unchanged over every grant in place of a held
       host)

Sub-queue storage and migration requests
----------------------------------------

A code review of the changes made after release 1.0 found the two faults
below in the RTL. Both are fixed in the RTL of release 1.1.

.. list-table:: Code review findings after release 1.0
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - Each channel kept its 32 sub-queues of 14 entries in flops, 502,163
       cells and 133,440 registers of the large build. The bank's sub-queue
       credits are shared by the channels, so a bank and host hold at most
       ``xq_depth`` entries over all channels, and at most a quarter of that
       storage was ever in use.
     - Medium
     - The bodies of the sub-queues of one channel and bank sit in two
       two-port RAMs written alike, one read port per issue stage,
       partitioned by host. Head, next and one prefetch entry stay in flops,
       the read addresses come from registers and the pops drive only the
       read enables (*Translated sub-queues* in the microarchitecture).
     - ``gx_chan_subq_tb``, ``gx_chan_subq_macro_tb`` (against a reference
       queue at eight depth and host counts), the channel benches, the
       latency, throughput, isolation, alone-then-all and sixteen-slot tests
   * - Q2
     - A migration request that found all 16 slots held, one of them still
       draining the host writes held for its copy, was refused and its
       command completed ``FAILED``, although the policy engine and software
       already counted that migration as ended.
     - Medium
     - A request that finds no slot free while any slot drains waits in the
       request register for the drain. Only a request that finds every slot
       running a copy is refused (*Migration* in the interface
       specification).
     - ``migrate_large``, ``migrate_small``, ``gx_top_drain_wait_large``,
       ``gx_top_drain_wait_small``

Compressed far pages
--------------------

The RTL of this release does not implement compressed far pages yet, and until
it does their registers are unmapped, so an access to one gets ``pslverr``, a
write to it is ignored and a read of it returns 0. The feature was reviewed
before its specification was written, by working cases through its meeting
with the migration protocol, the epochs, the policy and the response path
(rows 20 to 24). Each fix is part of
*Compressed far pages* in the interface specification. The rumur runs named
below exist and are described in the guide *Protocol models*. Every test marked
as planned is not written yet.

.. list-table:: Review findings on compressed far pages
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - A page is read while a plain demotion copies it, so the translation
       stage sets its accessed bit (bit 30) in the mask-written access array.
       The commit leaves the bit set, the far entry then reads as compressed,
       and later reads return half-lines of another page. A scanner visit
       that cleared bit 30 in far entries would turn compressed pages into
       plain ones in the same way.
     - High
     - Bit 30 is an accessed bit only in near entries. The translation stage
       sets it and the scanner tests and clears it only there, and every
       commit writes it with the new frame, set for a compressed destination
       and clear otherwise (*Remap entries of compressed pages*).
     - Planned: ``gx_top_compress_*`` with reads during a plain demotion,
       reads and a write after its commit, and a scanner sweep over table
       lines that hold compressed entries
   * - 21
     - A compressing demotion has every line COPIED and sends its commit. A
       write to line 9, granted just before the commit, goes to the source
       and returns line 9 to NOT_COPIED. The commit then applies, and the
       write is lost with the near frame.
     - High
     - The commit checks again at the translation stage, in the cycle in
       which it applies, that every line is COPIED with no return pending.
       Otherwise it is cancelled and sent again (*Demotion into a compressed
       frame*).
     - Migration model, compressing run (``make -C model
       migrate_compress``). Planned: ``gx_top_compress_*`` with writes to a
       copied line in the cycles around the commit
   * - 22
     - A promotion of a compressed page is running. A write to NOT_COPIED line
       12 starts that line's copy and completes at the destination, and then
       the engine's own token for line 12 copies the old line over the write.
       Tokens of a compressing attempt that has ended can land after the
       restart in the same way.
     - High
     - A token whose line is not NOT_COPIED at the translation stage is
       dropped and reported done. Tokens and copy completions carry the
       attempt number, and the restart waits until the ended attempt's tokens
       and copies have drained and discards their read data (*Migration out
       of a compressed frame*, *Demotion into a compressed frame*).
     - Migration model, compressed-source and compressing runs (``make -C
       model migrate_expand``, ``make -C model migrate_compress``).
       Planned: ``gx_top_compress_*`` with both races
   * - 23
     - A read waits at the destination for a COPYING line of a compressed
       source, and the copy fails. An abort can neither send the read back to
       the source nor ever release it, so the owner's queue and the epoch
       advance stop, and with them every host's migrations.
     - High
     - A copy error aborts the slot only while no request has been
       translated to the destination. After that the line's copy is retried
       once, and a second error writes a zero line, answers the held requests
       of the line with ``MEM_ERROR``, commits the page, logs ``LINE_LOST``
       and sets the fatal status (*Migration out of a compressed frame*).
     - Migration model, compressed-source run (``make -C model
       migrate_expand``). Planned: ``gx_top_compress_*`` with errors injected
       on copy reads from compressed frames while reads and writes are held
       at the destination
   * - 24
     - With a decode stage of its own, a read of a compressed page would take
       6 to 7 cycles from its R beat to the host response, against the 4
       allowed for every remap-cache hit.
     - Medium
     - The decode, one layer of 64-bit adds of base and sign-extended delta
       and a select by code, is folded into a stage that the R path already
       has and timed there (*Other units* under *Compressed far pages*).
     - Planned: ``gx_top_latency_*`` reading compressed pages, and ``make
       synth`` timing of the decode stage

The specification was then reviewed by one reviewer who had only the
requirements and the changed specification, and every row below is a fault
that the reviewer showed with a sequence of steps.

.. list-table:: Review findings on the compressed far pages specification
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Host h holds every far frame in its unused far reservation. Host g,
       without compression, issues 16 ``DEMOTE`` commands, and each demotion
       waits in a slot for a far frame that never comes. h then writes a
       compressed page, its expansion waits for a slot that is never
       released, and every later request of h in that bank waits with it.
     - High
     - The far rule is applied when a migration is requested, before it takes
       a slot. A plain demotion that gets no far frame, free or coming, is not
       requested and its ``DEMOTE`` or ``PIN`` completes ``FAILED``, and a
       restart that gets none aborts. An expansion chooses its destination
       before it waits for a slot, so a write that no frame can reach is
       answered at once (*Far reservations*, *Expansion on a write*,
       *Demotion into a compressed frame*).
     - Planned: ``gx_top_compress_*`` with every slot asked for by demotions
       that get no far frame and a write of the reserved host, and the
       restart's abort in the migration model
   * - S2
     - A ``PIN`` to far of compressed page P is accepted while no far frame can
       be given to its owner. A write of P parks behind that migration, which
       is then refused, so the write never replays and its host's bank stops.
       A promotion kept from starting by the fatal status does the same.
     - Medium
     - A write that waits for a migration of its page that ends without an
       install asks for an expansion at that point, as if it had just parked
       (*Expansion on a write*).
     - Planned: ``gx_top_compress_*`` with a write behind a refused ``PIN``
       to far, and the case in the migration model
   * - S3
     - A compressed page is promoted into a near frame that still holds
       another host's data. A line's copy fails twice, and the zero line write
       then gets ``SLVERR``. The line is marked COPIED all the same, the page
       commits, and a later read of the line returns the other host's data.
     - Medium
     - Requests to a lost line are answered with ``MEM_ERROR`` without a
       memory access. The zero line is written again after every error, and
       the line becomes COPIED only with its OKAY response (*Migration out of
       a compressed frame*).
     - Planned: ``gx_top_compress_*`` with errors on the zero line write
       while the line is read, and the case in the migration model
   * - S4
     - Host h, whose pages fit its reservations, writes a compressed page
       while another host's move to near is in flight, or while h's reserved
       near frame waits in the deferred-free queue. The promotion headroom is
       short for that moment, the far frames are reserved for others, and the
       write fails with ``CAPACITY``.
     - Medium
     - An expansion of a host below its near reservation waits and tries
       again while a near frame can still come for it, and fails only when
       none can (*Expansion on a write*, step 3).
     - Planned: ``gx_top_compress_*`` with writes of the reserved host during
       another host's promotion and during a deferred near frame's epoch
   * - S5
     - Host h expands a page into a far frame that waits in the deferred-free
       queue, which leaves h no unused far reservation. Host k's demotion then
       counts the same frame under the test for other hosts, and both wait for
       the one frame that the epoch releases.
     - Medium
     - A migration that the far rule allows takes a free far frame at once or
       claims one coming frame. The deferred-free queue hands far frames to
       the claims in order, and the other hosts' test counts only unclaimed
       frames (*Far reservations*).
     - Planned: ``gx_top_compress_*`` with two hosts waiting for one coming
       far frame
   * - S6
     - Software cuts the cap of host h, which has no far reservation and no
       compression, and raises the near reservation of host g, which holds
       every far frame in reserve. h's cap demotions never get a far frame, g
       never reaches its near reservation, and g gets ``CAPACITY`` errors
       although its pages fit its reservations.
     - Medium
     - The guarantee of *Far reservations* names its conditions. A host whose
       cap is cut keeps a far reservation of at least its pool pages less its
       new cap until the cut has taken effect, and a raised near reservation
       is covered by free frames or cap cuts. Cap demotions that wait hold no
       slot, and the command rules under *Compressed far pages* in *Groix-MTC
       registers* say that they can wait without bound.
     - Planned: ``gx_top_compress_*`` with a cap cut that meets the condition
       and one that does not
   * - S7
     - A lost line of one host's page set the fatal status, which stops every
       expansion, so every other host's writes to compressed pages failed
       with ``CAPACITY`` until reset.
     - Medium
     - ``LINE_LOST`` raises the ``FATAL`` interrupt cause and leaves
       ``STATUS.FATAL`` clear, which changes the fix of row 23. The guarantee
       names table write-back and list line errors as its exception (*Other
       units*, *Far reservations*).
     - Planned: ``gx_top_compress_*`` with a lost line of one host while
       another host expands pages
   * - S8
     - *Memory channels* gave the deferred-free entry as 32 bits, 16 to a
       line, while *Frame lists* gives 64 bits, eight to a line, for the
       release that builds compression. A region sized by the first overflows
       into the next region once that release is built. The table-init
       refusal rule of ``STATUS`` was stale too, and a refusal for
       ``COMP_FRAMES`` could not be told from the fault.
     - Low, High once built
     - *Memory channels* gives both entry layouts and region sizes by release,
       the refusal paragraph of ``STATUS`` points to *Compressed far pages*
       in *Groix-MTC registers*, info bit 32 of ``TABLE_INIT`` marks a
       ``COMP_FRAMES`` refusal, and ``sw/gx_regs.h`` gives the 64-bit entry
       and the region size.
     - Planned: ``gx_top_regs_*`` with each refusal and its fault info, and
       ``gx_top_compress_*`` with the deferred-free region filled to its end
   * - S9
     - Pool pages move from one host to another after table-init. Their far
       and compressed counts stay with the old owner, and the commits of the
       moved pages take the new owner's counts below zero.
     - Low
     - With compression or a far reservation configured, table-init must be
       run after every change of a pool range, and the counts are undefined
       otherwise (*Configuration and table-init*).
     - Planned: ``gx_top_compress_*`` with a pool range change followed by
       table-init and a check of both hosts' counts
   * - S10
     - In one cycle a copy write of a compressing demotion fails and another
       line is found not to fit. One rule aborted the slot and the other
       restarted it, and whether the discarded error was logged was not said.
     - Low
     - The end of the attempt is taken first, the error is discarded as one
       of the ended attempt, and it is logged as ``COPY`` (*Demotion into a
       compressed frame*).
     - Planned: ``gx_top_compress_*`` with a copy error and a line that does
       not fit in the same cycle
