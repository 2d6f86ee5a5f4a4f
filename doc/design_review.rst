Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it
and worked only from the requirements and the plan. A second review of the plan later
added six cases. Each row below gives the failing case that was shown, its severity,
the fix now in the design or the reason for none, and the test or run that covers it.
Unit tests are named as ``unit-<unit>`` followed by the case, top-level tests by their
name in ``dv/top.mk``, and protocol model runs by their name in ``dv/model/run.sh``. A
row whose covering test does not exist yet says so.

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
     - Model run ``credit`` (no cell arrives unreserved, no deadlock). ``unit-ecs``
       flood tests with 120 sources of 9,216-byte packets. Top-level ``loop_incast_120``
       (about 120 sources of 9,216-byte lossless packets, 128-byte cells, 512-byte
       credits, 2 us credit loop).
   * - 2. An ON/OFF flow status whose OFF is lost keeps a flow active for good, and a
       strict class sends every credit to an empty VOQ.
     - High
     - Flow status carries running totals of queued, sent and aged bytes, and a flow is
       active only while queued plus aged is ahead of granted. A refresh walker re-sends
       the flow status of a needy VOQ.
     - Model runs ``credit`` and ``credit_faults`` with message loss. ``unit-ecs``
       duplicate, stale and reordered flow status. Top-level ``plane_loss`` (data and
       control cell loss).
   * - 3. After an adapter reset, peers keep old sequence and flow-status totals, so
       new cells look late and new messages stale for thousands of cells.
     - High
     - Restart handshake with a software-advanced restart number and unsynchronized
       reorder contexts that rebase, specified in the credit protocol document.
     - Model run ``restart``. ``unit-rst``. Top-level ``reset_mid_traffic`` resets the
       device together with its peers, ``restart_device_alone`` resets the device alone
       and ``restart_peer_alone`` one peer alone, each under traffic, and
       ``restart_multicast`` resets the device alone with multicast running both ways.
   * - 4. Credits metered in bytes let four sources of 64-byte packets be granted 781 M
       cells a second against 533 M that admission takes.
     - High
     - The link receive-buffer level stops grants (built). The global cell shaper is not
       built in this release.
     - ``unit-ecs`` stops grants while a link is busy. The small-packet incast test is
       not written yet.
   * - 5. After idle, the first multicast cell became the base and was released, so
       its predecessor in a slower plane was dropped as late.
     - High
     - A rebase puts the release point one window below the cell, which then waits
       the skew timeout. A multicast context rebases after 16,384 idle cycles.
     - Model run ``reorder``. ``unit-ero`` cases ``rebase_slower_plane``,
       ``rebase_stream``, ``rebase_then_lower``, ``multicast_idle_rebase`` and
       ``multicast_short_idle``. Top-level ``mc_idle_rebase_cell128`` and
       ``mc_idle_rebase_cell256_one_class``.
   * - 6. With P's second and Q's first cell lost, reassembly joined P's first cell to
       Q's last cell with good CRCs.
     - High
     - Every cell carries its packet number, and reassembly drops a partial packet when
       it changes.
     - ``unit-ero`` case ``no_splice``. Top-level ``plane_loss``.
   * - 7. Credit reserved payload bytes while every cell takes a whole slot, and credit
       kept in aging VOQs was outside any count.
     - High
     - All buffer accounting is in slots, flow status reports cells, and an open flow
       keeps its reservation until everything reported sent has arrived or been
       written off.
     - Model run ``credit``. ``unit-ecs`` reservation tests. Pause out is built, but the
       host-pause test with small packets and long aging is not written yet.
   * - 8. An enqueue, a dequeue and a grant on three VOQs meet in one cycle and need
       two read-modify-writes of one table.
     - High
     - Queue and credit tables split by writer, with read copies and forwarding.
     - ``unit-ibm`` same-VOQ enqueue and dequeue in one cycle. ``unit-vca`` collisions
       on one and on three VOQs. Top-level ``tput_one_beat``.
   * - 9. Reorder timers fire while the adapter itself holds cells back, so a waiting
       cell is declared lost.
     - High
     - Reorder and reassembly timers stop while admission stalls or any link asserts
       XOFF, for at most ``ERO_STOP_LIMIT`` cycles in a row.
     - ``unit-ero`` cases ``timer_hold``, ``timeout_boundary``, ``timer_stop_bound`` and
       ``reassembly_timeout``. Top-level ``loop_skew_lossless``.
   * - 10. One cell per cycle gives no internal speedup with 128-byte cells.
     - None
     - No change. The smallest cell is one host beat, so a packet never has more
       cells than beats, and the fabric speedup is in the links.
     - Top-level ``tput_257``, ``tput_281`` and ``tput_282`` against the host-bus bound.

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
     - Sent and aged are reported separately, and the destination writes off bytes
       sent but not arrived after the skew timeout.
     - Model runs ``credit`` and ``credit_no_write_off``. ``unit-ecs`` lost cell written
       off. Top-level ``plane_loss``.
   * - 2. Credit that aged or was clamped is never granted again, so a later packet
       waits for unrelated traffic.
     - High
     - A flow is active while queued plus aged is ahead of granted, and clamped credit
       is reported as aged. A drained VOQ ages its balance after ``VCA_TIMERS``.
     - Model run ``credit_active_without_aged``. ``unit-ecs`` aged credit granted again.
       ``unit-vca`` clamped credit granted again and the aging case. Top-level
       ``credit_aging`` and ``credit_after_drain``.
   * - 3. Lossless multicast can fill the egress buffer with partial packets and hang
       the adapter.
     - High
     - A source starts a lossless multicast packet only with a permit from a pool per
       lossless class kept at one home adapter, and every egress holds one maximum packet
       per permit out of the unicast room. A fixed permit per source would need 9,144
       slots with 127 sources and 128-byte cells.
     - ``unit-mcp`` (home, source, loop, round robin, unmatched messages, reset under
       traffic) and ``unit-ecs`` permit slots. Top-level ``mc_incast_127`` (127 sources
       into the device as the home), ``mc_permit_source`` (the device as a source beside
       unicast, a peer as the home) and ``mc_permit_pool_one`` (one permit per class, so
       sources wait).
   * - 4. Reserving a maximum packet per open flow limits all-to-all traffic to about
       231 Gb/s.
     - High
     - The reservation of a flow is capped at echoed cells not yet arrived, and the
       source spends credit only on echoed packets.
     - Model run ``credit_no_echo_limit``. ``unit-ecs`` reservation capped at reported
       cells. Top-level ``uc_128_adapters``.
   * - 5. A cell sent before the peer sees a restart makes the restarted adapter rebase
       on it and drop thousands of new cells as late.
     - High
     - Restart becomes an acknowledged handshake with an epoch per adapter pair, and
       cells and messages of another epoch are dropped.
     - Model runs ``restart`` and ``restart_no_epoch``. ``unit-lnk`` epoch checks.
       Top-level ``restart_stale_cell``.
   * - 6. A flow closes when two of 36 cells have arrived, because arrived equals
       granted, and its room is given away.
     - High
     - A flow stays open until reported sent plus aged reaches granted and everything
       reported sent has arrived or been written off.
     - Model run ``credit_close_on_arrived``. ``unit-ecs`` reservation held while a
       packet is in flight.

Review of the memory mapping
----------------------------

The ASAP7 platform has one-port SRAM macros and small register files but no two-port
SRAM, so the plan was changed to map every RAM onto those. One reviewer worked cases
through the new mapping.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11. A cell written over two beats meets a cell read in its row sub-bank, so one
       macro sees a read and a write in one cycle.
     - High
     - Host receive holds each lane's open cell in flops and writes whole cells. One
       beat can complete two cells, so the allocator gives two slots in two sub-banks,
       neither of them the one being read.
     - ``unit-ibm`` and ``unit-hrx``, which require a write under a read, two writes with
       a read and a steered offer for 128, 192 and 256-byte cells, and the allocator test
       with free slots only in the sub-bank being read. The ``bvx_ram_1p`` checker is
       bound in every test.
   * - 12. The ingress next-pointer RAM needs two writes per cycle under breakout.
     - High
     - A cell-link RAM written by host receive and a packet-link RAM written by enqueue,
       each with one read and one write per cycle. The packet links stay indexed by the
       head slot of an earlier packet of the sublist rather than by the last cell.
     - ``unit-ibm``, which requires a cell link, a packet link and a read in one cycle
       for every cell size.
   * - 13. Reorder bitmaps without write mask need two reads and two writes per cycle.
     - High
     - An arrival table flipped by arrival and a release table flipped by release, each
       with read copies, and the window bank of an entry kept in its arrival word.
     - ``unit-ero`` case ``arrival_release_one_word``. Top-level ``tput_one_beat``.
   * - 14. Egress reference counts need one read and two writes per cycle with
       multicast.
     - High
     - Only the transmit side writes read counts, against the fanout in the descriptor.
       The last reader frees the slot, and unicast slots skip the table.
     - ``unit-eoq`` multicast phases with ports interleaving beats of one packet and the
       slot-freed-once checks of the eoq checker. Top-level ``mc_cell128`` and the other
       multicast tests.
   * - 15. The memory budget left out the doubling, the live bits and the free-slot
       bitmaps.
     - Medium
     - doc/design.rst lists every RAM with its depth, width, count and method, and
       ``make synth`` reports macros and flops by unit.
     - The memory table in doc/design.rst. ``make synth`` ran for eight of twelve units
       only, so the flop and macro totals of the device are not measured yet.
