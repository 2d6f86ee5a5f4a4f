Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it
and worked only from the requirements and the plan. A second review of the plan later
added six cases. Each row below gives the failing case that was shown, its severity,
the fix now in the design or the reason for none, and the test or run that covers it.
A row that names no existing test says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1. With 128-byte cells, 512-byte credits and about 120 sources of 9,216-byte
       packets, per-credit round robin fills the egress buffer with 8,160 slots of
       packets that all lack their last cells, so nothing completes.
     - High
     - A VOQ with a positive balance sends its head packet whole. Every open flow
       reserves room for its largest packet, and a closed flow opens only when the
       reservation has room.
     - Message model ``bvx_credit.m`` (reservation never exceeded, no deadlock). The
       directed top-level incast of maximum-size lossless packets is not written yet.
   * - 2. An ON/OFF flow status whose OFF is lost keeps a flow active for good, and a
       strict class sends every credit to an empty VOQ.
     - High
     - Flow status carries running totals of queued, sent and aged bytes, and a flow is
       active only while queued plus aged is ahead of granted.
     - Message model with message loss. The top-level test with control-cell loss is
       not written yet.
   * - 3. After an adapter reset, peers keep old sequence and flow-status totals, so
       new cells look late and new messages stale for thousands of cells.
     - High
     - Restart handshake with a software-advanced restart number and unsynchronized
       reorder contexts that rebase.
     - Restart is specified in the credit protocol document and not built in this
       release. No test yet.
   * - 4. Credits metered in bytes let four sources of 64-byte packets be granted 781 M
       cells a second against 533 M that admission takes.
     - High
     - Global cell shaper in the credit scheduler, and the link receive-buffer level
       joins buffer-aware throttling.
     - The receive-buffer stop is in the credit scheduler. The small-packet incast test
       is not written yet.
   * - 5. After idle, the first multicast cell became the base and was released, so
       its predecessor in a slower plane was dropped as late.
     - High
     - A rebase puts the release point one window below the cell, which then waits
       the skew timeout. The idle rebase time is 16,384 cycles.
     - Reorder model ``bvx_reorder.m`` (rebase with a slower predecessor). Multicast
       is not built in this release.
   * - 6. With P's second and Q's first cell lost, reassembly joined P's first cell to
       Q's last cell with good CRCs.
     - High
     - Every cell carries its packet number, and reassembly drops a partial packet when
       it changes.
     - Reorder unit testbench, lost-cell cases.
   * - 7. Credit reserved payload bytes while every cell takes a whole slot, and credit
       kept in aging VOQs was outside any count.
     - High
     - All buffer accounting is in slots, flow status reports cells, and an open flow
       keeps its reservation until arrivals plus aged credit reach its grants.
     - Message model (no cell arrives unreserved). The host-pause test with small
       packets is not written yet.
   * - 8. An enqueue, a dequeue and a grant on three VOQs meet in one cycle and need
       two read-modify-writes of one table.
     - High
     - Queue and credit tables split by writer, with read copies.
     - Buffer-manager and credit-accounting unit testbenches, collision cases.
   * - 9. Reorder timers fire while the adapter itself holds cells back, so a waiting
       cell is declared lost.
     - High
     - Reorder and reassembly timers stop while admission stalls or any link asserts
       XOFF.
     - Reorder unit testbench, timer hold case.
   * - 10. One cell per cycle gives no internal speedup with 128-byte cells.
     - None
     - No change. The smallest cell is one host beat, so a packet never has more
       cells than beats, and the fabric speedup is in the links.
     - Top-level throughput test, reported per packet size.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1. One lost cell leaves arrived plus aged short of granted for good, so the flow
       never closes, its VOQ starves and its reservation leaks.
     - High
     - Sent and aged are reported separately and refreshed, and the destination writes
       off bytes sent but not arrived after the write-off time.
     - Message model with cell loss (reservations return to zero). RTL of the
       write-off is not built in this release.
   * - 2. Credit that aged or was clamped is never granted again, so a later packet
       waits for unrelated traffic.
     - High
     - A flow is active while queued plus aged is ahead of granted, and clamped credit
       is reported as aged.
     - Message model. Credit-scheduler unit testbench, aged-credit case.
   * - 3. Lossless multicast can fill the egress buffer with partial packets and hang
       the adapter.
     - High
     - Not built in this release. The plan is permits for lossless multicast packets
       in flight, each with a maximum-packet reservation at every egress.
     - Multicast is not built. No test yet.
   * - 4. Reserving a maximum packet per open flow limits all-to-all traffic to about
       231 Gb/s.
     - High
     - The reservation of a flow is capped at reported cells not yet arrived, and a
       source spends credit only on packets reported before the grant (the echo).
     - Message model (no cell arrives unreserved with the cap). The all-to-all
       throughput test at 128 adapters measures the effect.
   * - 5. A cell sent before the peer sees a restart makes the restarted adapter rebase
       on it and drop thousands of new cells as late.
     - High
     - Restart becomes an acknowledged handshake with an epoch per adapter pair, and
       cells and messages of another epoch are dropped.
     - Specified in the credit protocol document. Not built in this release and not
       tested.
   * - 6. A flow closes when two of 36 cells have arrived, because arrived equals
       granted, and its room is given away.
     - High
     - A flow stays open until reported sent plus aged reaches granted and everything
       reported sent has arrived or been written off.
     - Message model (close rule). Credit-scheduler unit testbench, overdraft case.
