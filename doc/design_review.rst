Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. A second review of the
plan added cases R1 to R4. Each row gives the failing case, its severity, the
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
   * - S8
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
   * - S9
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
   * - S11
     - After a cut of ``CLASS_SHARE`` from 2048 to 512, the window around the
       cut may hold the old share's transfers and then the new share's, 1,280
       in all, above the 512 that a check of the programmed share expects.
     - Low
     - After a cut the class issues nothing while the trailing window holds as
       many transfers as the new share. The limiter counts transfers in
       buckets of 256 cycles, whose sum covers the window.
     - ``share_limiter``

Guaranteed-rate arbitration
---------------------------

The specification of the rate counters, the per-host table-read queues and the
grant bound was reviewed before the arbitration was built. These rows concern
the arbiters and the class queue. Rows G2 and G6 to G10 belong to the remap
bank, the host ports, the hot-page tracker and the copy path, and are not
listed here.

.. list-table:: Review findings on guaranteed-rate arbitration
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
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
   * - G3
     - A class transfer or write bubble that is charged to a host is also
       taken out of the offered cycles, so the charge never raises another
       host's share. Two backlogged hosts of weight 1, one with its page
       copied, split the channel as if nothing were charged.
     - Medium
     - A charged class transfer or bubble leaves its cycle offered, so every
       host gains in it and the charge takes the place of a grant.
     - ``gx_rate_tier_tb`` for the counters, *Open* for the two-host channel
       case
   * - G4
     - The bank arbiters keep the same counters, but T(h) counts only class
       cycles. Their unoffered cycles are not bounded by the class share.
     - Medium
     - Write bubbles are charged as a second grant and stay offered, so only
       scanner visits are unoffered at a bank. *Open*: no bound is stated
       for the bank arbiters.
     - *Open*
   * - G5
     - If a cancelled grant returns its deficit round robin credit, a host at
       its tracker maximum is granted, cancelled and refunded every cycle, and
       another host waits for the whole round trip of the first host's reads.
     - Medium
     - A cancelled grant keeps its turn. Only its rate charge is returned.
     - ``wdrr-share*`` proofs, in which any grant may be refunded
   * - G11
     - The share s in T(h) is undefined when ``CLASS_SHARE`` changes. A raise
       at the start of an interval lengthens the wait past T(h).
     - Low
     - s is the largest share in force in the interval and the 4,096 cycles
       before it. The limiter's window across a cut is a separate item.
     - Specification only
   * - G12
     - ``RATE_BURST`` and ``RATE_WINDOW`` were not in the register map. A burst
       of 0 caps the counter below W, so a backlogged host facing one that
       empties its queue every 64 cycles is served about once in 64 cycles.
       The enabled hosts and the quantum were undefined.
     - Low
     - Both registers are in the map. A burst of 0 acts as 1. W sums the
       quanta of every host port of the build, and the quantum is the weight,
       or 1 for a weight of 0.
     - ``gx_top_regs_*``, ``gx_rate_tier_tb``
