Beaverton-XBAR design
=====================

Beaverton-XBAR is a chain of units on one clock, each built to handle one cell or one
packet per cycle. Ingress units carve host packets into a 4 MiB cell buffer, queue them
per destination port and class, and spray them over sixteen links once credit allows.
Egress units admit cells into a 2 MiB buffer, restore per-source order, reassemble
packets, queue them per local port and class, send them to the host, and grant credit to
remote sources. This document tells you how each unit is built and why, so that you can
change one without breaking what its neighbors rely on. For what is seen at the ports and
registers, see the *Beaverton-XBAR interface specification*, and for the message rules,
*Credit and reorder protocol*. Neither is repeated here.

::

   Ingress

   host rx --> bvx_hrx --> bvx_ibm <=========> bvx_dsp --> bvx_lnk x16, transmit --> planes
                              |   requests and     ^  ^
                              |   cells            |  |
                   enqueue,   v                    |  +-- bvx_hlt: usable links,
                   done     bvx_vca ---------------+      reachability, plane xoff
                                 tokens, flow status

   Egress

   planes --> bvx_lnk x16, receive --> bvx_eoq admission --> bvx_ero --> bvx_eoq queues
                  |                        |                    |            |
                  | messages               | arrivals           | skips      | packets
                  v                        v                    |            v
            bvx_msg_merge -- status --> bvx_ecs <---------------+         bvx_eps --> host tx
                  |                        |                                 ^
                  | grants                 | grants                       pause in
                  v                        v
               bvx_vca                  bvx_dsp

   bvx_reg: APB, configuration, port map, counters, interrupt

Every RAM is an instance of the library wrapper ``bvx_ram_1r1w``. It has one read port
and one write port, returns old data when a read meets a write to the same address, and
has a read latency of one or two cycles. Most decisions below follow from that. A table
that a pipeline reads and writes needs forwarding for back-to-back operations on one
entry, and a table with several writers is split so that each part has one writer. No
unit searches a RAM. Queues are linked lists with their ends in flops, and sets are
bitmaps picked in two registered levels.

Clock and reset
---------------

The whole block runs on ``clk`` and resets synchronously on ``rst_n`` low. All control
state is reset, and no RAM content is assumed. Each unit that keeps RAM state clears or
fills it after reset, one or two entries per cycle, while the register block counts the
initialization time of 16,400 cycles (the ingress slot count plus 16) and then raises
``cfg.run``. Every unit keeps its ports idle until ``run`` is high.

==================  =========================================================  ==========
Unit                State filled or cleared                                    Cycles
==================  =========================================================  ==========
``bvx_ibm``         Free list (two slots a cycle), tail, head and total        8,192
                    tables
``bvx_vca``         Every copy of every credit table                           4,104
``bvx_eoq``         Free list, released reference counts                       8,192
``bvx_ero``         Occupancy bitmaps, reassembly contexts                     8,192
``bvx_ecs``         Both flow table banks                                      4,096
``bvx_reg``         Both port map copies                                       512
==================  =========================================================  ==========

Every fill ends well inside the 16,400 cycles. If you enlarge a table, keep its fill
inside that time as well. The register checker asserts that both free lists are ready
when ``run`` rises.

Host receive (bvx_hrx)
----------------------

Host receive keeps one packet context per ``hrx_tid`` lane, eight in all, in flops, so
beats of different ports can interleave freely. The first beat of a packet starts a fresh
context and captures the sideband and whether the lane is the enabled first lane of a
port. A packet on any other lane still runs through its own context and ends as a port
fault.

Cells are carved without a rotator. A beat is two 64-byte halves and a slot is four
64-byte banks, so the context keeps the bank offset of the next half. With 128-byte cells
every beat starts a slot, and with 256-byte cells two beats fill one. With 192-byte cells
the grid repeats every three beats, and in the middle beat the lower half finishes bank 2
of the current slot while the upper half goes to bank 0 of a new one. A beat therefore
never writes a bank twice, which the checker asserts.

A slot is taken from the head of the free list whenever the grid needs a new cell. If
the free list is empty the packet is marked, its remaining beats are taken without being
written, and it ends as a buffer drop. The context also links each new cell to the cell
two places before it (cell *i* to cell *i* + 2), and hands the slot of the second cell
with the packet end. The buffer manager then follows two interleaved chains and has a
spare cycle for every next-pointer read.

The port map is read on the first beat of every packet. The answer arrives in the next
cycle and is kept per lane, or used directly when the packet ends on its first beat.
The checks run in the cycle after the last beat, on registered copies of the context, and
the packet end reaches the buffer manager one cycle later.

*Not built in this release:* multicast tagging. A multicast packet is carved and stored
like any other and then dropped as a group fault.

Ingress buffer manager (bvx_ibm)
--------------------------------

The buffer manager is split into a free list (``bvx_ibm_freelist``), a dropped-chain
walker (``bvx_ibm_discard``), an enqueue pipeline (``bvx_ibm_enqueue``), a service engine
(``bvx_ibm_dequeue``) and a chain reader (``bvx_ibm_chain``) used by the walker and the
engine.

Cell buffer and free list
~~~~~~~~~~~~~~~~~~~~~~~~~

The cell buffer is four banks of 16,384 x 512 bits, one 64-byte quarter of every slot per
bank. Host receive writes up to two banks a cycle, and the service engine reads all four
banks of one slot a cycle.

The free list takes up to two slots a cycle (from the service engine and the
dropped-chain walker) and gives one. It is a circular list over two RAM banks of 8,192
entries, steered by entry parity so that two pushes in one cycle land in different banks.
A four-entry prefetch FIFO holds the head entries, so host receive sees the next free
slot without a RAM read. Filling two slots a cycle sets the 8,192-cycle fill time.

Enqueue
~~~~~~~

A good packet end is appended to its queue as a whole chain. The queue tables are split
by writer. The enqueue side owns the tail table (the tail packet of each of two sublists
and the enqueued packet and cell totals) and keeps a read copy of the dequeue totals. The
service engine owns the head table and keeps a read copy of the enqueued totals.

The enqueue pipeline reads the tail entry and the dequeue-total copy in the cycle of the
packet end, and writes the tail entry and reports the append to credit accounting in the
next cycle. The tail entry written in the previous cycle is forwarded, so packets for one
queue can end in consecutive cycles. The dequeue totals are taken from the service in
progress on that queue, else from its write-back in this cycle or the previous one, else
from the RAM copy, so the append sees the dequeue side as of the start of the cycle.

Packets alternate between the two sublists of a queue. A packet appended while its queue
holds fewer than two packets, so that its sublist is empty, is written to the
first-packet table of its sublist. Any other packet is written to a per-slot packet list
at the head slot of the previous packet of its sublist. When packet *n* starts, the
engine fetches packet *n* + 2 while *n* + 1 is already known, which lets it start one
single-cell packet per cycle with a one-cycle RAM.

Service engine
~~~~~~~~~~~~~~

The dispatcher asks for a queue with a byte budget and a packet limit. The engine refuses
a request for a queue that is already anywhere in the engine, so a queue is never served
twice at once, and keeps up to three requests waiting behind the active one. A request
reads the head table, both first-packet entries and the enqueued-total copy, and merges
the append of the previous cycle, which the read missed. Waiting and active services
merge every append of their queue as it happens.

The active service takes one step per cycle. It starts a packet, sends the next cell of
the packet in progress, or ends. A packet starts only while the budget is positive, the
packet limit is not used up and a packet is queued, and is then sent whole, so the budget
can go negative by less than one packet. Whether another packet follows is decided at the
last cell of the current one, so packets of one service leave without a bubble.

The chain reader keeps up to two known next pointers and reads the pointer two cells
ahead over the interleaved links. Cell data is read from the four banks in the cycle of
the step into a four-entry output queue, and a step is issued only while that queue has
room. A slot returns to the free list one cycle after its data was read. The service
report (bytes, cells and packets served, and whether the queue is empty) leaves after the
last cell of the service. Any append to the queue that meets the report on its way clears
its empty flag, so credit accounting never sees a stale one.

Dropped packets
~~~~~~~~~~~~~~~

A dropped packet end goes to a 16-entry FIFO of chains. The walker frees one chain at a
time, one slot a cycle, with its own copy of the next-pointer RAM, written by the same
link writes as the engine's copy. Host receive stops taking beats while four or fewer
entries of the FIFO are free, which covers the packet ends already in its pipeline.

Occupied slots are counted in total, per class and per source lane and class, in flops,
for the admission and pause of a later release. Nothing reads these counts yet.

*Not built in this release:* dynamic admission thresholds (``ING_ADMIT`` and ``ING_XOFF``
are stored and not used), pause generation (``pause_out`` is tied low) and headroom drops
for lossless classes. The eight multicast queues exist but never receive a packet.

VOQ credit accounting (bvx_vca)
-------------------------------

Credit accounting keeps running totals per queue in tables split by writer, updated by
three event lanes. The enqueue lane adds each appended packet to the queued totals, the
service-done lane adds the bytes of each finished service to the sent total, and the
grant lane takes the grant totals that are ahead and updates the credit total (granted
bytes less what the clamp removed). The balance is the credit total minus the sent total.

==========  ==================  ===========================  ============================
Table       Writer              Copies (readers)             Contents
==========  ==================  ===========================  ============================
queued      enqueue lane        4 (enqueue, service done,    Queued bytes
                                grant, flow status)
info        enqueue lane        2 (enqueue, flow status)     Queued cells, destination
                                                             adapter and lane, known flag
sent        service-done lane   5 (every lane, token issue,  Sent bytes
                                flow status)
granted     grant lane          2 (grant, flow status)       Granted bytes and echoed cells
credit      grant lane          5 (every lane, token issue,  Granted bytes less clamped
                                flow status)                 bytes
report      flow-status issue   1 (enqueue)                  Queued bytes at the last flow
                                                             status
==========  ==================  ===========================  ============================

Each table is a ``bvx_vca_table`` with one RAM copy per reader, all written together, so
every reader has its own read port. A lane registers its event (s0), reads (s1),
registers the operands (s2), and computes and writes in s3. A table forwards the writes
of the current and previous cycle at s1 and the write of the current cycle at s2 and s3,
so a lane sees every earlier write to its entry, whichever lane made it, and back-to-back
events on one queue need no stall. The grant lane charges a service-done of the same
queue in the same cycle before it clamps, so the balance is the same in every order of
events. Each clamp sum is written whole, so that it maps to one carry-save tree and one
adder.

Tokens
~~~~~~

Each queue owns one eligibility token, held by credit accounting, waiting in the
dispatcher, or in service. A bit per queue in flops marks the tokens that credit
accounting holds. A lane that sees the token held and the queue eligible (a packet queued
and, for unicast, a positive balance) sets the queue in a pending set. When the enqueue
and grant lanes would both release one token in a cycle, the grant lane alone does. The
service-done lane releases the token again at once if the queue is still eligible.

The pending set is a 4,160-bit vector with a two-level round robin. The first level picks
one of 65 groups of 64 bits and is registered, the second picks a bit in that group, so
no cycle looks at more than 64 bits. A picked queue reads its balance and leaves as a
token with that budget. Multicast queues get an unlimited budget.

Flow status
~~~~~~~~~~~

Flow status has a second pending set of the same kind. The enqueue lane sets it when the
queue becomes needy, when the queued bytes have grown by the status step since the last
flow status, and on any append under a positive balance. The service-done lane sets it
when a service leaves the balance at zero or below, and the grant lane on a clamp and on a
grant message that advances nothing while the balance is not positive. The message is one
snapshot of all tables, read by the flow-status copies in one cycle, and its aged total is
the granted bytes minus the credit total. A queue that never held a packet sends nothing,
since its destination is not known. Picks start only while the eight-entry message FIFO
has room for every pick in flight.

A refresh walker visits one unicast queue per cycle, so a sweep takes 4,096 cycles. It
reads its own copies of the queued, credit and destination tables and a table of 16-bit
stamps of the cycle of each queue's last flow status. A queue with a known destination
that is needy and whose last flow status is at least the refresh period of
``VCA_TIMERS`` old gets its flow status re-sent through the pending bitmap, as a fourth
setter beside the three lanes. The stamp wraps at 16 bits, so refresh periods above
about 61,000 cycles can miss a visit.

*Not built in this release:* credit aging of an idle balance (the aging field of
``VCA_TIMERS`` is not read), the refresh of a queue that waits for an echo, the echo
condition of eligibility (a queue is eligible on a positive balance alone), restart, and
the flush of queues toward an unreachable destination.

Ingress dispatcher and sprayer (bvx_dsp)
----------------------------------------

The dispatcher is split into service selection (``bvx_dsp_ready``), cell numbering and
spraying (``bvx_dsp_spray``) and message spraying (``bvx_dsp_ctl``).

Service selection
~~~~~~~~~~~~~~~~~

Tokens join a ready list per class, linked through a 4,104-entry next-pointer RAM with
head, second entry, tail and count in flops. The entry behind the new head is fetched
when the head is popped, so a list can be popped in every cycle while a token joins it.
The budget of each token waits in a second RAM. Multicast queues wait in an eight-bit
mask instead.

The choice is made in one cycle. A two-way deficit round robin splits service between
unicast and multicast, a class is chosen by strict priority or deficit round robin, and
the head of its list is served. Deficits are charged with the bytes of each finished
service. A lone weighted requester restarts from one quantum, so a long service neither
stalls it nor leaves it a debt. Round robin among the queues of a class follows from the
list order, because a served queue that is still eligible rejoins the tail. Requests pass
through a three-entry FIFO, enough for one to leave, one to wait and one to arrive in
every cycle. The buffer manager serves one queue at a time, so the cells of a packet
always leave back to back and are never preempted by a higher class.

Numbering and spraying
~~~~~~~~~~~~~~~~~~~~~~

Cells from the buffer manager pass through a two-entry FIFO into one output stage. On the
way in, a cell takes the next sequence number of its destination adapter from 128
counters in flops (one more serves multicast), and the packet number of its first cell.
The header is built here, and the link adds ``xoff`` and the HEC.

In the output stage a deficit round robin in bytes picks one of the links that are
usable, reach the destination, are free of plane ``xoff`` and have room for a whole cell.
When none of them has credit left, only those links are refilled, by the wire size of the
longest cell, so a link that is masked or busy banks no credit.

Messages
~~~~~~~~

Flow status and grants each have a lane with a two-entry input FIFO and a held message.
Each lane picks a usable link that reaches the peer and has room, by round robin, and a
grant avoids the link that the flow status took in the same cycle, so two messages can
leave per cycle. An unreachable message is dropped rather than held, so it never blocks
the lane.

*Not built in this release:* multicast backpressure, the hold-down flush of queues toward
an unreachable destination, and restart messages.

Fabric link layer (bvx_lnk)
---------------------------

Each of the 16 links has a control packer (``bvx_lnk_pack``), a transmit side
(``bvx_lnk_tx``) and a receive side (``bvx_lnk_rx``).

Transmit
~~~~~~~~

The transmit buffer holds four whole cells in a header RAM and 16 payload RAMs, one per
payload beat, so the dispatcher hands over a 2,048-bit cell in one cycle. Four cells
cover the time the dispatcher needs to see ``cell_ready`` fall.

At each cell boundary a sequencer picks a control cell first, then a data cell unless the
plane asserts ``xoff``, then an idle cell when the idle interval has passed or the local
``xoff`` has changed since the last header. Stage one reads the payload RAM or message
store and builds the header with the current local ``xoff`` and its HEC. Stage two runs
the CRC-32 and fills the trailer. A beat is issued only while the four-entry output FIFO
has room for every beat in flight. While the link is flushed, queued data and control
cells are discarded at cell boundaries and counted.

The control packer accepts one message a cycle into a 16-entry store. It keeps one open
cell at a time and closes it when a message for another destination arrives, when it
holds eight messages, or when the packing wait has passed. Closed cells wait as
descriptors in a four-entry FIFO, and the messages stay in the store until sent.

Receive
~~~~~~~

The receive side registers each PCS beat and steps a delineation state (hunt, header,
payload, trailer). In hunt every beat is tested as a header, and a good HEC with a length
of at most 256 bytes locks the state. A bad expected header returns to hunt. The CRC-32
is compared at the trailer, and the ``xoff`` of every good header is taken at once.

A data cell is written beat by beat into a 64-cell receive buffer (a header RAM and 16
payload RAMs) and committed only at a good trailer, so a bad cell is dropped by not moving
the commit pointer. Control messages are staged in a 16-entry store and committed the same
way, and reachability bitmaps are reported at a good trailer. Local ``xoff`` rises when
the free cells reach the XOFF level and falls at the XON level, with a cell in progress
counted as taken. After ``xoff`` rises, up to 43 beats can pass before its header has
left, and the plane stops within 64 more beats, which at three beats per smallest cell is
at most 37 cells. This is why you must keep the XOFF level at 40 or more.

Message merge (bvx_msg_merge)
-----------------------------

Received messages leave the 16 receive sides on their own path, so a stalled egress
admission never holds up credit messages. The merge sorts the offers by type. Grants and
flow status each have a 16-way round-robin arbiter and a two-entry FIFO that breaks the
ready path, so one grant and one flow status pass per cycle. Messages of other types
(multicast pause and restart included) are discarded one per cycle and counted.

Link and plane health monitor (bvx_hlt)
---------------------------------------

The health monitor keeps a state per link in flops (down, waiting for reachability,
holding, up). Block lock moves a link from down to waiting, a good reachability cell
moves it to holding, and after the return hold without a HEC or CRC error it is up. An
error during the hold restarts the count. Loss of lock takes an up link down in the next
cycle, and so does a reachability timeout when the check is enabled. A link that is not
up is flushed.

The reachability table is 16 bitmaps of 128 adapters in flops, one per link, replaced by
each good reachability cell. The sprayer sees a registered usable mask (up, not going
down, link and plane enabled), a multicast mask of links whose plane reaches every active
adapter, the table itself, and the plane ``xoff`` of each link. Removal reaches the
sprayer one cycle after the health monitor sees it.

*Not built in this release:* CRC-rate faults over a window (an error only restarts the
return hold), hitless software removal (clearing an enable only masks the link, and the
drained state of the transmit side is reported but not used), checks of the plane number,
and the unreachable hold-down.

Egress output queues (bvx_eoq)
------------------------------

The output queue unit holds the egress cell buffer and does both admission and packet
queueing.

Admission
~~~~~~~~~

A 16-way round robin picks one link receive buffer per cycle. A cell is admitted when a
free slot is at the head of the free list and reorder can take the cell. The cell is
written whole into four banks of 8,192 x 512 bits in the next cycle, and its header
fields go to reorder with the slot. The free list is an 8,192-entry circular list with a
four-entry prefetch FIFO. A cycle in which a cell waits and no slot is free counts as an
admission stall, which also stops the reorder timers. Every admission is reported to the
credit scheduler as an arrival for its flow.

Packet queues
~~~~~~~~~~~~~

Reassembly hands whole packets as chains of slots. The 64 packet queues, one per local
lane and class, keep head, tail, packet count and slot count in flops. The descriptor of
each packet is stored at its head slot and the packet links in a second 8,192-entry RAM,
so no per-queue RAM is needed. A pop answers in the next cycle. A pop of the queue popped
in the previous cycle takes its head from that pop's link read, and a packet appended
behind the head being popped is taken from the append, since the RAM would return the
old link.

The port scheduler may hand an unstarted packet back to the head of its queue when its
class is paused. Enqueues are held in that cycle, because both write the packet link RAM.

Release
~~~~~~~

Slots are freed by reference count, so that multicast replication can be added without
a change of structure. A granted count is written at admission. A released count per slot
is a read-modify-write that forwards the previous cycle's write, and the slot returns to
the free list when it reaches the granted count. References are dropped by the port
scheduler, one slot a cycle, and by a walker that frees chains from reassembly with its
own copy of the chain links and yields to the port scheduler.

*Not built in this release:* multicast replication (the granted count is always one),
multicast admission and multicast backpressure.

Egress reorder and reassembly (bvx_ero)
---------------------------------------

Reorder keeps one context per source adapter, 128 in all, each with a window of 1,024
sequence numbers. The context table (``bvx_ero_context``) keeps in flops, per context, the
synchronized flag, the release point, a state (idle, release burst or search), the lowest
waiting cell (offset, deadline and an expired flag) and a 32-bit summary with one bit per
window word that holds a waiting cell.

Window and occupancy
~~~~~~~~~~~~~~~~~~~~

The slot of each waiting cell is stored in the window RAM at its context and sequence
number modulo 1,024, in two banks by sequence parity so that a release and a head probe
can read in the same cycle. An entry holds a waiting cell when two bitmaps differ, one
toggled by arrivals and one by releases, so each bitmap has a single writer. Both are kept
in three copies, one per reader (arrival, release engine and search). The descriptor and
arrival time of a cell are stored per slot.

Arrival
~~~~~~~

The arrival pipeline (``bvx_ero_arrival``) reads both bitmap words of a cell in its first
stage. In the second it classifies the cell against the release point after any release
of the same cycle, with the bitmap writes of the current and previous cycle forwarded. A
cell is stored, dropped, used to rebase an unsynchronized context, or found to overrun the
window. An overrun slides the window at once when no waiting cell can lie below the
target. That holds for an idle context whose lowest cell is above the target, for a
context in search whose target lies below what the search has already ruled out, and for
the context of the release burst when the target lies within the free run that the burst
has in its words. Otherwise the cell is held, which stops both stages and the timer clock
until the release point reaches the target. Because the input ready comes from flops, the
first stage flags a possible overrun a cycle early and closes the input.

Release and search
~~~~~~~~~~~~~~~~~~

A context is eligible when it is idle and its lowest waiting cell is at the release point,
has expired, or lies below an overrun target. The release engine (``bvx_ero_release``)
picks one by a registered round robin within eight groups of 16 and a second round robin
among the group winners. It releases that cell, then continues on the same context, one
cell a cycle, while the next number is present in the current or the prefetched following
bitmap word. The window entry is read in the release cycle, before a later arrival one
window higher can reuse it.

At the first gap the engine hands the context to the search (``bvx_ero_search``) and picks
another context in the same cycle. The search never loops over the window. If the words
already loaded do not hold the next cell, the first set bit of the summary names its
word, one bitmap read gives the bit, and a probe reads the window entry and arrival time
of that cell. The result is merged with any cell that arrived meanwhile, so a lower cell
that arrived during the search still becomes the head. The search takes a bounded number
of cycles whatever the gap.

Skipped sequence numbers are counted per source in flops and reported to the credit
scheduler one per cycle by a two-level round robin like the release picker.

Reassembly
~~~~~~~~~~

A released cell reads its descriptor, then the reassembly context of its source, lane and
class (8,192 contexts in one RAM) in a one-stage read-modify-write that forwards the
previous write. A first cell opens a packet, a cell with the expected packet number and
index is chained, and the last cell hands the whole packet to an eight-entry FIFO. A cell
that does not fit drops the partial packet as one chain and the rest of its packet slot by
slot. Releases stop while the output FIFOs lack room for every cell already between the
window read and reassembly.

*Not built in this release:* multicast contexts (multicast cells are dropped at arrival),
the multicast idle rebase, the reassembly timeout (``ERO_REASSEMBLY`` is not read), and
restart. A packet that lost its last cell is dropped only when the next packet of its
flow starts.

Egress credit scheduler (bvx_ecs)
---------------------------------

Flow table
~~~~~~~~~~

The credit scheduler keeps 8,192 flows (lane, class and source) in two RAM banks chosen
by the low source bit. An entry holds the reported, arrived and written-off totals and the
write-off mark, and the credit fields (granted bytes, echoed cells, credit slots,
reservation, bytes taken in this opening, source deficit, open and listed flags).

Each bank runs one operation a cycle. An admission arrival always takes its bank, and one
grant attempt, flow status or walker visit may use the other bank. A walker visit that
has waited 15 cycles goes first, and flow status alternates with grant attempts.

A bank reads its entry, updates the report fields in stage one, and updates the credit
fields and writes the whole entry in stage two. Stage one forwards the entry that stage
two is writing and the one written a cycle before, and stage two forwards the credit
fields of the two previous writes, so operations on one flow in consecutive cycles see
each other. Stage three registers the outcome for the grant FIFO, the active lists and
the reservation totals.

Grants follow the rules of the protocol document. The room check compares the new
reservation with the room plus the flow's own reservation minus the changes still being
added, so no subtraction follows a minimum. The slots of a maximum packet come from a
multiply by a constant rather than a divide. A walker visits every flow once per refresh
period for write-off and polls, and the write-off time is the skew timeout on a clock
that stops with the reorder timers.

Hierarchy
~~~~~~~~~

Active flows wait in 64 lists, one per output queue, linked through an 8,192-entry
next-pointer RAM with head, tail and count in flops, and each list has at most one attempt
in flight. The class level picks a list per lane by strict priority or deficit round robin
and is registered, and the port level picks a lane the same way in the next cycle. The
source level is the list order, with a per-flow deficit in the flow table that keeps a
flow at the head while it has quantum left. Stage one looks up the quantum and strict bit
of the source in ``ECS_SOURCE``. A strict flow is appended at the head of its list and is
kept there after every grant. The append waits while the list has an attempt in flight,
because an outcome always applies to the head. Every level is charged the credit size per
grant. A list whose flows have all been refused in turn is set aside until the next
append or a retry timer, so a strict list that waits for room cannot block the others.

Reservation and throttling
~~~~~~~~~~~~~~~~~~~~~~~~~~

The reservation unit (``bvx_ecs_reserve``) sums the reservation changes of both banks, in
total and per output queue, and compares occupancy plus reservation with the queue, slow
and stop thresholds. Above the slow threshold one attempt is made every four cycles, and
none above the stop threshold. The number of link receive buffers asserting ``xoff`` is
counted each cycle and compared with the two levels of ``ECS_LINK_THROTTLE``. Openings
are limited by the lower of the stop threshold and the buffer size.

Shapers
~~~~~~~

Each possible first lane has a token bucket (``bvx_ecs_shaper``) that the port level checks
before it picks the lane, and every grant to the port takes one credit from it when its
outcome returns. The bucket holds tokens in 1/65,536 byte, so the rate is exact to a few
parts per million, and it may run into debt by the attempts still in flight. A port that
is not rated in ``ECS_PORT_RATE`` fills at its share of the host transmit bus (16 bytes per
cycle per lane, 68.2 Gb/s) times ``ECS_OVERSPEED``/16. The bucket is 32 credits deep, so
the tokens of a short gap in demand are not lost. A lane whose bucket is empty drops out
of the port round and rejoins it with no deficit.

The global cell shaper gains one cell per cycle, the rate of egress admission, and holds
every grant while it is below zero. Each grant takes the cells that its credit can bring
(``step_charge``), found from the bytes per cell of the flow's data that has not yet
arrived. A flow status stores that density in the flow entry as one of nine steps from 64
to 256 bytes per cell, rounded down, so the estimate is high by at most a quarter. The
charge is capped by the cells that the flow still has to send. Both shapers act on the
outcome of an attempt, three to five cycles after the pick, which adds a few grants of
burst and no error in the long-run rate.

The same stored density sizes the reservation. A grant adds the cells of one credit at the
flow's density, where it used to add one slot per 64 bytes, and every arriving cell frees
one slot. With 256-byte cells and 2,048-byte credits the old rule grew a long-open flow by
24 slots a grant until its reservation reached the stop threshold and held every grant.

*Not built in this release:* multicast flows.

Egress port scheduler (bvx_eps)
-------------------------------

The port scheduler has a context per possible first lane. Each context selects a class by
strict priority or WRR in packets (``bvx_eps_class_select``), skipping paused classes,
and prefetches up to three packets. One pop per cycle is granted by round robin across
ports.

A context walks its packet one host beat at a time. A beat covers two 64-byte chunks,
which with 192-byte cells may lie in two slots, so the context reads the next slot of the
chain ahead of time, and a beat that needs a successor that is not known yet waits. The
bank reads of a beat take two cycles and the beat enters a four-entry output FIFO. Beats
are shared among ports by an eight-way round robin over lanes, in which each lane
requests for the port that owns it, so a port gets a share in proportion to its lane
count. Slots whose last chunk has been read are freed through two four-entry FIFOs.

``pause_in`` is registered once. A packet starts only while its class is not paused. A
prefetched packet of a paused class is handed back to the head of its queue, the newest
first so that the queue keeps its order. A started packet whose first beat has not yet
been offered is handed back last.

Registers (bvx_reg)
-------------------

The register block selects read data in the APB setup phase and completes every access in
the access phase. It holds the configuration registers in flops and drives the
``config_t`` structure that every unit reads. The port map is kept in two RAM copies,
written together, one read by host receive and one by APB, and both are cleared during
initialization because a RAM has no reset. The 172 counters are 32-bit flop
registers. Each unit reports its events as registered pulses, the register block
registers them once more and then counts, so a counter includes an event in reads whose
setup phase is two cycles later. The interrupt status is four sticky bits.

*Not built in this release:* the restart number is stored and not used, the counters are
flops rather than a counter RAM, and the interrupt tree has no sources beyond the four
status bits.

Common library
--------------

The package ``bvx_pkg`` holds the sizes, the cell, message, configuration and event
structures, the breakout, flow and queue index functions, ``total_ahead``, the HEC and the
CRC-32 beat update. The interfaces ``bvx_*_if`` carry the modports between units. Besides
``bvx_ram_1r1w``, the library has ``bvx_fifo``, a FIFO in flops with a count output, and
``bvx_rr_arbiter``, a mask-based round-robin arbiter that moves past the winner when told
to advance and so never loops over its requesters. ``bvx_fifo_checker`` is bound to every
``bvx_fifo``, and ``bvx_handshake_checker`` is used by the unit checkers on valid and ready
channels.

Top level (bvx_top)
-------------------

The top level has flat ports and connects the units through interface instances. Its only
logic is the timer hold of reorder, which is the admission stall or the local ``xoff`` of
any link. The credit scheduler forms its write-off clock from the same two conditions.

Pipeline latencies
------------------

The table gives the cycles of the main paths as the RTL is written. They are counted from
the source, not measured, and you should recount a path after changing its unit.

===================================================  ======  ==================================
Path                                                 Cycles  Note
===================================================  ======  ==================================
Host beat to bank write                              1       Registered in host receive
Last host beat to packet end at the buffer manager   2       Checks, then hand-over
Packet end to append and enqueue event               1       Tail RAM read, then write
Credit event to table write                          4       Stages s0 to s3
Pending pick to token at the dispatcher              3       Balance read and registers
Cell from the buffer manager to a link               2       Cell FIFO, numbering stage
Link transmit start to PCS beat                      3       Stage one, stage two, output FIFO
Lock loss to link removed from the sprayer           1       Registered usable mask
Admission to egress bank write                       1       Whole cell in one cycle
Reorder arrival                                      2       Bitmap read, classify and write
Release to reassembly                                3       Window, descriptor, context
Flow table operation to grant message                3       Stage one, stage two, outcome
Egress beat issue to output FIFO                     2       Bank read latency
Event to counter                                     2       Unit register, register block
===================================================  ======  ==================================

Bound checkers
--------------

Each checker is a separate module that binds itself to its unit. The checkers are listed
in ``rtl/bvx_checkers.f``, so any build that reads that list gets them.

=============================  ==============================================================
Checker                        Main assertions
=============================  ==============================================================
``bvx_hrx_checker``            Ready rule, at most two banks per beat, a good packet has a
                               legal length and exactly the cells it needs
``bvx_ibm_checker``            Slots allocated only when free and freed only when owned, free
                               plus owned is the slot count, one report per service request,
                               no FIFO overflow, cell handshake
``bvx_ibm_dequeue_checker``    One service per queue in the engine, dequeued never passes
                               enqueued, one step per cycle
``bvx_vca_checker``            One token per queue in one place, balance between minus one
                               maximum packet and the limit at every lane, budget positive,
                               empty flags agree with the totals
``bvx_vca_table_checker``      Every forwarded value equals a shadow array of all writes
``bvx_dsp_checker``            Services only of listed queues, one cell per cycle to a ready,
                               reaching link without ``xoff``, sequence numbers count up per
                               destination, cells of a packet consecutive with the right
                               index and packet number, messages only to reaching links
``bvx_lnk_tx_checker``         Handshakes, no output FIFO overflow, one boundary decision per
                               cycle, no data cell started under plane ``xoff``
``bvx_lnk_rx_checker``         Handshakes, no receive-buffer overflow, known control outputs
``bvx_lnk_pack_checker``       An open cell holds one to seven messages, a closing cell finds
                               room
``bvx_msg_merge_checker``      Handshakes, each output carries only its own message type
``bvx_hlt_checker``            Usable links are up and enabled, lock loss removes a link in
                               the next cycle
``bvx_eoq_checker``            Every slot allocated and released exactly once, occupancy
                               equals the owned count, enqueued cell counts match the bytes,
                               pops answered in the next cycle, hand-backs never meet an
                               enqueue
``bvx_eoq_free_list_checker``  Never more free slots than slots, prefetch within depth
``bvx_ero_checker``            Every slot leaves reorder exactly once, releases only inside
                               the window of a synchronized context, a burst releases at the
                               release point, input closed while a cell is held, a summary bit
                               names a busy word
``bvx_ecs_checker``            One outcome of each kind per cycle, one attempt in flight per
                               list, results return to the list that was tried, total
                               reservation within the buffer and never negative
``bvx_ecs_shaper_checker``     Port buckets owe at most one grant per class list, and the cell
                               shaper owes at most one estimate per list and stays within its
                               depth
``bvx_eps_checker``            Host handshake and byte-enable rules, sideband constant over a
                               packet, pops only of unpaused queues, hand-backs only of paused
                               ones, one beat per cycle
``bvx_reg_checker``            Free lists ready before ``run``, refusal only during
                               initialization, ``run`` never falls outside reset
=============================  ==============================================================

Memories
--------

The table lists every RAM instance with the sizes the RTL gives it. All RAMs have a read
latency of one cycle except the egress cell banks. A kbit is 1,024 bits, and the link rows
count all 16 links.

===========  ==============================================  =========  ==============  =======
Unit         RAM                                             Instances  Entries x bits  kbit
===========  ==============================================  =========  ==============  =======
``bvx_ibm``  Cell banks                                      4          16,384 x 512    32,768
``bvx_ibm``  Free list banks                                 2          8,192 x 14      224
``bvx_ibm``  Cell next pointers, engine and walker copies    2          16,384 x 14     448
``bvx_ibm``  Packet list                                     1          16,384 x 88     1,408
``bvx_ibm``  Tail table                                      1          4,104 x 58      232
``bvx_ibm``  Dequeue totals, read copy                       1          4,104 x 30      120
``bvx_ibm``  Head table                                      1          4,104 x 208     834
``bvx_ibm``  First packet per sublist                        2          4,104 x 88      705
``bvx_ibm``  Enqueued totals, read copy                      1          4,104 x 15      60
``bvx_vca``  Queued, sent, credit and report copies          17         4,104 x 24      1,635
``bvx_vca``  Info copies                                     3          4,104 x 35      421
``bvx_vca``  Flow-status stamps                              1          4,104 x 16      64
``bvx_vca``  Granted copies                                  2          4,104 x 48      385
``bvx_dsp``  Token budgets                                   1          4,104 x 21      84
``bvx_dsp``  Ready-list next pointers                        1          4,104 x 13      52
``bvx_lnk``  Transmit header and payload                     17 x 16    4 x 128         136
``bvx_lnk``  Receive header and payload                      17 x 16    64 x 128        2,176
``bvx_lnk``  Control packer message store                    16         16 x 128        32
``bvx_lnk``  Received message store                          16         16 x 135        34
``bvx_eoq``  Cell banks, read latency 2                      4          8,192 x 512     16,384
``bvx_eoq``  Free list, cell links, walker links,            4          8,192 x 13      416
             packet links
``bvx_eoq``  Granted and released reference counts           2          8,192 x 4       64
``bvx_eoq``  Packet descriptors                              1          8,192 x 61      488
``bvx_ero``  Arrival and release bitmaps, three copies each  6          4,096 x 32      768
``bvx_ero``  Window banks                                    2          65,536 x 13     1,664
``bvx_ero``  Cell descriptors                                1          8,192 x 53      424
``bvx_ero``  Arrival times                                   1          8,192 x 24      192
``bvx_ero``  Reassembly contexts                             1          8,192 x 73      584
``bvx_ecs``  Flow table banks                                2          4,096 x 336     2,688
``bvx_ecs``  Active-list next pointers                       1          8,192 x 7       56
``bvx_reg``  Port map copies                                 2          512 x 11        11
===========  ==============================================  =========  ==============  =======

The RAMs hold about 65,000 kbit, of which the two cell buffers take 49,152 kbit. Against
the memory budget of *Beaverton-XBAR architecture* (section Memory budget), the reorder
windows are less than half the size, because there are no multicast contexts and a slot
number needs only 13 bits, and there are 8,192 reassembly contexts rather than 9,216,
again because multicast has none.

State that is read as a whole every cycle is kept in flops even where it is large. This
covers the token and pending bits of credit accounting (three vectors of about 4,100
bits), the 129 sequence counters of the sprayer, the reachability table, the reorder
context table with its summaries and skip counts, and the 176 counters.
