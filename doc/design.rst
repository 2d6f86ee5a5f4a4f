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

The ASAP7 platform has one-port SRAM macros (``fakeram7``, one access per cycle and no
write mask) and small register files with one read and one write port (``fakeregfile``).
It has no two-port SRAM, so every RAM in the design is an instance of one of three library
wrappers:

* ``bvx_ram_1p`` is one one-port macro. It takes a read and a write request, and its bound
  checker fires when both arrive in one cycle, so the caller must keep them apart. The cell
  buffers use it directly, in row sub-banks, and so does the reorder window, whose bank
  bits sit in the arrival table.
* ``bvx_regfile_1r1w`` is one register-file macro with a read and a write port.
* ``bvx_ram_1r1w`` is a table with one read and one write per cycle at addresses the
  pipeline does not choose. It returns old data when a read meets a write to the same
  address and has a read latency of one or two cycles. Up to 4,096 bits it is built from
  flops, up to 128 entries from register files, and above that from two full-depth
  ``bvx_ram_1p`` banks with a live-bank bit per entry. A read uses the bank that holds the
  entry, and a write goes to the other bank when that one is being read, then moves the
  live bit. Live bits sit in flops, grouped in words with a valid bit per word that reset
  clears, so an entry reads bank 0 until it is first written.

Most decisions below follow from that. A table that a pipeline reads and writes needs
forwarding for back-to-back operations on one entry, and a table with several writers is
split so that each part has one writer. No unit searches a RAM. Queues are linked lists
with their ends in flops, and sets are bitmaps picked in two registered levels.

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
``bvx_ibm``         Tail, head and total tables (the free-slot maps reset      8,192
                    in one cycle)
``bvx_vca``         Every copy of every credit table                           4,104
``bvx_eoq``         Read counts                                                8,192
``bvx_ero``         Occupancy bitmaps, reassembly contexts                     9,216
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

Cells are written whole. Each lane holds the open part of its current cell in flops,
never more than one beat, and the context keeps its offset in 64-byte units (0, 1 or 2).
With 128-byte cells every beat is a cell. With 256-byte cells the first beat is held and
the second completes the cell. With 192-byte cells the grid repeats every three beats: the
first beat is held, the lower half of the second completes the cell and its upper half is
held, and the third beat completes the next cell. A cell is joined from the held part and
the beat and written in the cycle after its last beat, so no cell is ever half written.

One beat completes at most two cells. That happens only with 192-byte cells, when the
last beat of a packet both completes the held cell and carries a tail of at most 64
bytes in its upper half. The buffer manager offers two slots in different sub-banks every
cycle. A beat takes one slot per cell that it completes, all of them or none. If it
cannot, the packet is marked, its remaining beats are taken without being written, and it
ends as a buffer drop. The tail cell is written to the first two columns of its row only.

Each new cell is linked to the cell two places before it (cell *i* to cell *i* + 2), so
the buffer manager follows two interleaved chains and has a spare cycle for every link
read. The last cell of a packet gets no link, because the buffer manager takes it from the
tail slot of the packet end. A beat that completes two cells therefore writes one link at
most. The packet end carries the head, second and tail slots.

The first beat also admits or refuses the packet from the flags of the buffer manager,
as described under its admission. A refused packet takes no slot, its remaining beats are
taken without being written, and its end carries the reason.

The port map is read on the first beat of every packet. The answer arrives in the next
cycle and is kept per lane, or used directly when the packet ends on its first beat.
The checks run in the cycle after the last beat, on registered copies of the context, and
the packet end reaches the buffer manager one cycle later.

*Not built in this release:* multicast tagging. A multicast packet is carved and stored
like any other and then dropped as a group fault.

Ingress buffer manager (bvx_ibm)
--------------------------------

The buffer manager is split into a slot allocator (``bvx_ibm_alloc``), the cell buffer
(``bvx_ibm_cells``), a dropped-chain walker (``bvx_ibm_discard``), an enqueue pipeline
(``bvx_ibm_enqueue``), a service engine (``bvx_ibm_dequeue``) and a chain reader
(``bvx_ibm_chain``) used by the walker and the engine.

Cell buffer
~~~~~~~~~~~

The cell buffer is 64 row sub-banks of 256 slots. A sub-bank is one row of eight
``bvx_ram_1p`` macros of 256 x 256 bits, so one slot is one 2,048-bit word across the row.
Slot bits [13:8] select the sub-bank and bits [7:0] the row address. Every access uses the
whole row, apart from the short tail cell, which writes the first two macros.

In one cycle the buffer takes up to two cell writes from host receive and one cell read
from the service engine, each in its own sub-bank. The service engine decides its read a
cycle before the read and the buffer delays it by two register stages. The allocator
therefore sees, one cycle ahead, the sub-bank that is read in the cycle of each host
write, and the host never writes there. The read data is selected by the registered
sub-bank number and lands in the engine three cycles after the step.

=============  =====  ==========  ==================  ======  ==========================
RAM            Depth  Width       Macro or method     Count   Note
=============  =====  ==========  ==================  ======  ==========================
Cell buffer    256    2,048 bits  fakeram7_256x256    512     64 row sub-banks of 8
Cell links     16K    14 bits     ``bvx_ram_1r1w``    2       Engine and walker copies
Packet list    16K    102 bits    ``bvx_ram_1r1w``    1       Holds the tail slot too
=============  =====  ==========  ==================  ======  ==========================

The cell buffer adds the held cells of host receive (eight lanes of 1,024 bits), the two
write buses (2,560 bits), the read pipeline and the eight-entry output queue of the
service engine (8 x 2,048 bits).

Slot allocator
~~~~~~~~~~~~~~

Free slots are kept per sub-bank in flops: a 256-bit map of free rows and one ready slot
held outside the map. The ready slot is refilled from the lowest set bit of the map in
the cycle it is taken, or whenever it is empty, so a sub-bank that holds a free slot
always has one ready. A slot handed back by the service engine or the dropped-chain walker
is registered once and then set in its map, so it can be offered two cycles after its
release.

The allocator offers the ready slots of the lowest and the highest eligible sub-bank. A
sub-bank is eligible when it has a ready slot and is not read in the next cycle. Both
picks are priority encoders over 64 registered bits, and taking an offer only selects
between the held and the refilled ready slot. Two releases and two allocations can meet
in one sub-bank in a cycle.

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

The dispatcher asks for a queue with a byte budget and a packet limit. The engine keeps up
to three requests waiting behind the active one, served in request order. A request
reads the head table, both first-packet entries and the enqueued-total copy, and merges
the append of the previous cycle, which the read missed. Waiting and active services
merge every append of their queue as it happens.

A request may name a queue that is already in the engine. It then waits like any other,
and its copy of the queue state is replaced whenever a service of that queue writes back,
including a write-back that met its table read one cycle earlier. When it is next in line
as the service of its own queue ends, it takes that service's final state directly and
starts on the following cycle, so one queue can be served back to back with no idle
cycle. The packet-list read of the last start then completes the new service instead of
the write-back. The write-back that is skipped this way is stale, and the following
service of that queue always writes back again before anything reads it.

The active service takes one step per cycle. It starts a packet, sends the next cell of
the packet in progress, or ends. A packet starts only while the budget is positive, the
packet limit is not used up and a packet is queued, and is then sent whole, so the budget
can go negative by less than one packet. Whether another packet follows is decided at the
last cell of the current one, so packets of one service leave without a bubble. A packet
limit of zero means no limit. Such a service gives way at a packet boundary, after at
least one packet, as soon as another request waits, and before its byte or cell count
could wrap in the report. Its packet count saturates at 255. Credit accounting can add a
top-up to the budget of one service of a queue, the active one first, then the oldest
waiting one, then the one being read. Credit accounting must keep a budget and its
top-ups below 2^21 bytes, because the engine does not saturate the signed budget. The
engine registers a top-up and adds it in the next cycle, which a service that ends in that cycle loses, and so is a top-up for a queue
with no service in the engine. The active budget takes the packet length and the top-up
in one carry-save step ahead of a single adder, because the length arrives late from the
descriptor select.

The chain reader keeps up to two known next pointers and reads the pointer two cells
ahead over the interleaved links. For the last cell of a packet it takes the tail slot
from the packet descriptor instead of a link. Cell data arrives three cycles after the
step in an eight-entry output queue, and a step is issued only while the queue has room
for every cell in flight. A slot is handed back in the cycle its data arrives. The service
report (bytes, cells and packets served, and whether the queue is empty) leaves after the
last cell of the service. Any append to the queue that meets the report on its way clears
its empty flag, so credit accounting never sees a stale one.

Dropped packets
~~~~~~~~~~~~~~~

A dropped packet end goes to a 16-entry FIFO of chains. The walker frees one chain at a
time, one slot a cycle, with its own copy of the cell-link RAM, written by the same link
writes as the engine's copy. Host receive stops taking beats while four or fewer
entries of the FIFO are free, which covers the packet ends already in its pipeline.

A packet refused by admission joins the same FIFO. Drops from host receive are delayed by
one cycle on their way there, so they line up with the refusals, which come one cycle
after the packet end. The two can never meet in one cycle because each packet end is
either dropped by host receive or offered to admission.

A unicast packet whose destination adapter is set in the flush vector of
``bvx_flush_if`` is dropped in the enqueue stage like a packet over its queue limit. A
packet already queued toward such an adapter is dropped by the service engine when a
service reaches it at a packet start. Its cells are stepped through as usual but not read,
each slot is handed back when its step lands, and the service report counts the packet as
served, so credit accounting can write its bytes off. Credit accounting hands out the
token of such a queue whatever its credit, so the dispatcher asks for it. A packet whose
first cell has already left is finished. The flush acts on the adapter that the port map
gave the packet at its first beat, and both kinds of drop are counted together.

Admission and pause
~~~~~~~~~~~~~~~~~~~

Host receive decides on a packet at its first beat from flags that the buffer manager
registers every cycle, so the decision is a lookup and a refused packet never takes a
slot. The buffer manager counts taken slots per class and per source lane and class in
flops. A count rises with the slots popped for that packet (host receive sends the class
and lane with every pop) and falls when a cell is read or a dropped chain is walked (the
dropped-chain FIFO carries class and lane for that). From these counts it registers
``class_room`` (the class limit has room for a maximum packet plus 4) and ``flow_room``
(the headroom level has room for a maximum packet plus 4), and the cells of a maximum
packet. A 192-byte cell count divides by three as a multiply by 171 and a shift of 9,
which is exact below 256 units of 64 bytes.

Lossy packets are kept out of a lossless reserve. The buffer manager registers the free
slots above the reserve less a margin of 24 slots as ``lossy_spare``. Host receive keeps
the sum of a maximum packet for every lossy packet in progress, and registers whether the
spare covers that sum plus two more maximum packets, one of them for a packet that starts
while the flag is computed. A lossy packet starts only on that flag, so an admitted lossy
packet always finds its slots and never reaches into the reserve. The pops are registered
before they reach the counts, because they come late in the cycle from the host beat, so
the flags read counts up to three cycles old.

Pause has two parts. Each source lane and class has its own XOFF and XON state on the
slots it holds in its queues, and one shared state follows the free-slot count with its
own XOFF and XON levels. The shared state is applied, through one register stage, to
every lossless class of every enabled port.

The queue limit still acts at the packet end in the enqueue stage, where the queue
occupancy is known from the tail entry and the dequeue totals. A packet refused there
writes no tail entry and sends no enqueue event, and its chain goes to the dropped-chain
FIFO. A packet refused at its first beat reaches the buffer manager as an empty packet end
with a refusal flag, only for its count. The own pause state is one flop per source lane
and class, driven by the occupancy counted from the append, and it is cleared at once for
a class that is not lossless.

*Not built in this release:* the eight multicast queues exist but never receive a packet.

VOQ credit accounting (bvx_vca)
-------------------------------

Credit accounting keeps running totals per queue in tables split by writer, updated by
four event lanes. The enqueue lane adds each appended packet to the queued totals. The
dequeue lane watches the cells leaving the buffer manager and adds the bytes of every
packet to the dequeued total when its first cell is taken. The service-done lane adds the
bytes of each finished service to the sent total. The grant lane takes the grant totals
that are ahead and updates the credit total (granted bytes less what the clamp removed).
The balance is the credit total minus the dequeued total, so it is exact while a service
is still running, and a grant that arrives during a long service is clamped against what
the queue really holds. The sent total only feeds flow status and the backlog test.

==========  ==================  ===========================  ============================
Table       Writer              Copies (readers)             Contents
==========  ==================  ===========================  ============================
queued      enqueue lane        5 (enqueue, service done,    Queued bytes
                                grant, flow status, walker)
info        enqueue lane        3 (enqueue, flow status,     Queued cells, destination
                                walker)                      adapter and lane, known flag
sent        service-done lane   4 (service done, grant,      Sent bytes
                                flow status, walker)
dequeued    dequeue lane        6 (every lane, token issue,  Bytes of every packet whose
                                walker)                      first cell has left
idle        service-done lane   2 (walker, grant)            Cycle stamp of the last drain
granted     grant lane          2 (grant, flow status)       Granted bytes and echoed cells
credit      grant lane          6 (every lane, token issue,  Granted bytes less clamped
                                flow status, walker)         and aged bytes
report      flow-status issue   1 (enqueue)                  Queued bytes at the last flow
                                                             status
stamp       flow-status issue   1 (walker)                   Cycle stamp of the last flow
                                                             status
==========  ==================  ===========================  ============================

Each table is a ``bvx_vca_table`` with one RAM copy per reader, all written together, so
every reader has its own read port. A lane registers its event (s0), reads (s1),
registers the operands (s2), and computes and writes in s3. A table forwards the writes
of the current and previous cycle at s1 and the write of the current cycle at s2 and s3,
so a lane sees every earlier write to its entry, whichever lane made it, and back-to-back
events on one queue need no stall. The grant lane charges a packet start of the same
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

A token that the service-done lane releases skips the pending set when the issue stage
is free in that cycle, and leaves with the balance that the lane has just read. This takes
five cycles off the loop of a queue that is served alone. The loop from the end of one
service to the start of the next is still about 16 cycles, so a single queue of one-beat
packets reaches about 0.94 packets per cycle (255 packets per service at most).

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

Credit aging
~~~~~~~~~~~~

The service-done lane writes the current 16-bit cycle stamp into an idle table whenever a
service leaves its queue empty. The walker also reads the idle stamp, the sent total and
the dequeued total of the queue it visits. A queue that is empty, holds its token, has a
positive balance and drained at least the aging time of ``VCA_TIMERS`` ago is handed to
a one-entry aging request.

The request enters the grant lane in a cycle without a grant message, so the credit table
keeps its single writer. At s3 the grant lane checks every condition again, since a
packet may have arrived since the visit, and then writes the credit total down to the
dequeued total. The balance becomes zero, the aged total of the next flow status grows by
the old balance, and a flow status is queued. A queue whose destination is not known
ages without one. The balance is judged at s2 for this write, because the s3 copy of the
credit table forwards the aging write itself.

A grant that arrives after the queue drained is kept until the same deadline, because
the stamp is not moved by grants. Aging happens on the first walker visit at least the
aging time after the drain, so it comes up to one sweep (4,096 cycles) late. An aging
time of zero turns aging off.

*Not built in this release:* the refresh of a queue that waits for an echo, the echo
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

The eight multicast queues, one per class, are chosen among themselves by a second
instance of the class picker, with the same strict set and weights as unicast, and
charged with the bytes of each multicast service. A multicast class is left out of the
choice while its bit of ``mc_pause`` is set, which stops new services of that class but
lets a service already requested finish. Because a class has a single multicast queue and
up to three services can be in flight, a strict multicast class takes about a fifth of
the bytes against seven busy weighted classes, not all of them. No credit is needed, so
a multicast token always carries an unlimited budget.

Numbering and spraying
~~~~~~~~~~~~~~~~~~~~~~

Cells from the buffer manager pass through one register stage and a two-entry FIFO into
one output stage. The first cell of a multicast packet reads the adapter set of its group
from the group table as it is taken, and the answer, which comes a cycle later, joins the
cell in the register stage. Later cells of the packet reuse it, so a table write takes
effect for packets whose first cell is taken after it. On the way out of the FIFO, a cell
takes the next sequence number of its destination adapter from 128 counters in flops (one
more serves multicast), and the packet number of its first cell. The header is built
here, and the link adds ``xoff`` and the HEC.

In the output stage a deficit round robin in bytes picks one of the links that are
usable, reach the destination, are free of plane ``xoff`` and have room for a whole cell.
For a multicast cell a link reaches the destination when its adapter set holds every
active adapter of the group. When none of them has credit left, only those links are
refilled, by the wire size of the longest cell, so a link that is masked or busy banks no
credit.

A multicast cell that no usable link covers counts its cycles in the output stage. After
``DSP_HOLD_DOWN`` cycles it is discarded instead of sent, and so is every later cell of
its packet, which the stream delivers next. The drop is counted once per packet. The
whole stream waits behind the held cell, so the hold-down bounds how long a badly
configured group can stop unicast traffic.

Messages
~~~~~~~~

Flow status and grants each have a lane with a two-entry input FIFO and a held message.
Each lane picks a usable link that reaches the peer and has room, by round robin, and a
grant avoids the link that the flow status took in the same cycle, so two messages can
leave per cycle. An unreachable message is dropped rather than held, so it never blocks
the lane.

*Not built in this release:* the hold-down flush of queues toward an unreachable
destination, and restart messages. ``mc_pause`` is tied low in ``bvx_top`` until the link
layer drives it.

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

Both sides update the CRC-32 over a whole beat in one cycle with ``bvx_crc32_beat``. It
derives, at elaboration, the set of state and beat bits that feed each CRC bit from the
byte-serial update in the package, and builds each CRC bit as one XOR tree over that set.
The tree is eight XOR levels deep, where the byte-serial form left a chain of more than 40
gates in the receive beat register to CRC state path.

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
(restart included) are discarded one per cycle and counted.

Multicast pause does not use the message store at all. Each receive side ORs the class
bits of every pause message in a control cell into a staging register and reports them
for one cycle after a good trailer, so a pause never waits behind grants. The merge ORs
the reports of all 16 links and loads a 16-bit down counter per class with the expiry.
The class stays stopped toward the dispatcher until its counter runs out.

Multicast pause source (bvx_mc_pause)
-------------------------------------

The source masks the egress congestion vector with ``LOSSLESS`` and asks every link to
send a pause when a class is newly congested or when the refresh interval has passed.
Each transmit side holds one pending pause, a later request replacing the classes of one
not yet sent. The pending pause goes ahead of control and data cells at the next cell
boundary, so it waits at most for one cell of 256 bytes. It is kept only by a link in
service and dropped when the link is flushed.

Link and plane health monitor (bvx_hlt)
---------------------------------------

The health monitor keeps a state per link in flops (down, waiting for reachability,
holding, up, draining). Block lock moves a link from down to waiting, a good reachability cell
moves it to holding, and after the return hold without a HEC or CRC error it is up. An
error during the hold restarts the count. Loss of lock takes an up link down in the next
cycle, and so does a reachability timeout when the check is enabled. A link that is not
up is flushed.

The reachability table is 16 bitmaps of 128 adapters in flops, one per link, replaced by
each good reachability cell and cleared on a fault or when the reachability age passes
the timeout. The age counts in the holding, up and draining states, so a drained link
cannot return on stale reachability. The dispatcher sees these registered signals:

==================  ===================================================================
Signal              Meaning
==================  ===================================================================
usable              Link up, not going down, link and plane enabled
adapters            The table itself, one bitmap per link, not registered
multicast_usable    Usable and the table holds every active adapter
unreached           Per link, the active adapters that its table does not hold
reachable           Adapters held by the table of at least one usable link
peer_xoff           Plane ``xoff`` of each link, not registered
==================  ===================================================================

A multicast cell may use link *l* when ``usable[l]`` is set and its group's adapter set
has no bit in common with ``unreached[l]``, so the per-group check is one AND and
reduction per link. ``reachable`` serves the hold-down of queues toward an unreachable
adapter. Removal reaches the sprayer one cycle after the health monitor sees it.

Error rate is measured with one window counter for all links, which counts down from
the window length and clears every link's 8-bit error count when it reaches zero. A
link's count runs only while the link is up. The error that brings the count to the
threshold is compared against the count before it, so the link leaves the usable mask in
the same cycle as it would for a loss of lock.

Software removal adds a draining state. When a link's enable or its plane's enable is
cleared, an up link leaves the usable mask at once but is not flushed. It stays in the
draining state until the transmit side reports empty for two cycles in a row, because
the sprayer and the control lanes can hand over one more cell or message in the cycle
before they see the mask fall. It then moves to the holding state with a fresh count,
so a link enabled again returns only after a clean hold. A link enabled again while
draining goes straight back to up. Faults are taken in the draining state as in the up
state, and only these count as a link down. The checker asserts that a link never
leaves the draining state without a fault while its transmit side holds a cell.

*Not built in this release:* checks of the plane number and the unreachable hold-down.

Egress output queues (bvx_eoq)
------------------------------

The output queue unit holds the egress cell buffer and does both admission and packet
queueing.

Cell buffer
~~~~~~~~~~~

The buffer has 8,192 slots of 256 bytes in 32 row sub-banks (``bvx_eoq_buffer``). A
sub-bank holds 256 slots and is eight one-port macros of 256 x 256 bits side by side, so
a slot number is a 5-bit sub-bank and an 8-bit row. A cell is written whole in one cycle
into all eight macros of its sub-bank. A host beat reads up to four 64-byte chunks, each a
pair of macros, from at most two slots. Each chunk has its own address, so the two slots
of a crossing beat may share a sub-bank.

A beat read is registered twice before it reaches the macros, which gives a read latency
of three cycles. The first register tells the allocator which sub-banks the macros read in
the next cycle, and the allocator never gives a slot in one of them, so a write never meets
a read on a macro.

Admission
~~~~~~~~~

A 16-way round robin picks one link receive buffer per cycle. A cell is admitted when the
allocator offers a slot and reorder can take the cell. The cell is written in the next
cycle, and its header fields go to reorder with the slot. Every admission is reported to
the credit scheduler as an arrival for its flow.

The allocator (``bvx_eoq_alloc``) keeps a 256-bit free map and one ready slot per
sub-bank, all in flops. A sub-bank whose ready slot is taken loads the lowest free row of
its map in the same cycle, so it can give a slot every cycle. The allocator takes the
lowest sub-bank that has a ready slot and is not read in the write cycle. A cycle in
which a cell waits and no such slot exists counts as an admission stall, which also stops
the reorder timers. Near a full buffer this happens when the only free slots lie in a
sub-bank being read, and the cell is then admitted in the first cycle that the sub-bank
is not read.

Cell links
~~~~~~~~~~

Reassembly writes one link per cell into the successor RAM. Because the transmit side
must not use a RAM output as a RAM address in the same cycle, ``bvx_eoq_links`` also
builds a skip RAM that holds, for each cell, the slot two cells further on. A link from
*a* to *b* reads the predecessor of *a* and the first-cell flag of *a*, which admission
wrote. If *a* is not a first cell, the skip entry of the predecessor is set to *b* two
cycles later, after the predecessor has been registered. A packet is enqueued at least
one cycle after its last link, and its skip entries are complete before the port
scheduler can read them.

Multicast replication
~~~~~~~~~~~~~~~~~~~~~

Reassembly hands whole packets as chains of slots (``bvx_eoq_replicate``). A unicast
packet goes to the queue of its lane and class in the cycle it is taken. A multicast
packet reads the lane set of its group from the group table of the register block in the
cycle it is taken. The lane set is masked with the lanes that are the first lane of an
enabled port, and the result is registered together with its population count, which is
the number of readers (fanout) of every slot of the packet. From the second cycle after
the packet was taken, one copy per cycle goes to the queue of the lowest lane left, in the
packet's class. A cycle in which the port scheduler hands a packet back carries no copy.
No other packet is taken until the last copy is queued. A multicast packet whose masked
lane set is empty is handed to the chain walker and freed.

Packet queues
~~~~~~~~~~~~~

The 64 packet queues, one per local lane and class, keep packet count and slot count in
flops. Each queue is two linked lists that enqueue and pop use in turn, with the heads and
tails of both in flops. The descriptor of each packet, with its fanout, is stored at its
head slot by the first copy and is shared by all copies, so a popped packet takes its lane
and class from the queue. The packet links are indexed by lane and head slot (65,536
entries), because a multicast packet is linked into the queues of several lanes. A pop
answers in the next cycle, and the link it reads is registered into the list head. Since
the two lists alternate, back-to-back pops of one queue never use a head that is still on
its way from the RAM, and one queue can be popped every cycle. A packet appended behind
the head being popped is taken from the append, since the RAM would return the old link.

The port scheduler may hand an unstarted packet back to the head of its queue when its
class is paused. The packet goes in front of the list that is not next, and that list
becomes next. Enqueues are held in that cycle, because both write the packet link RAM.

Release
~~~~~~~

The port scheduler reports each slot once its last chunk has been read, one slot a cycle,
together with the number of ports that read the slot. A slot with one reader is freed at
once. For a slot with more readers, a read count per slot is a read-modify-write that
forwards the previous cycle's write. The reader that brings the count to the number of
readers writes zero and frees the slot, so a free slot always holds zero and admission
never writes the table. The table is cleared after reset in 8,192 cycles. A walker frees
chains dropped by reassembly with its own copy of the chain links. It registers each link
before using it as an address, so it frees one slot every other cycle, and it yields to
the port scheduler.

Multicast admission
~~~~~~~~~~~~~~~~~~~

A kind table written at admission holds the multicast flag and class of every slot, and
the release stage reads it, so a counter per class can follow the multicast slots from
the write of a cell to the release of its slot. Each counter is compared with the two
thresholds of ``EOQ_MC_ADMIT`` into registered flags. The replication stage drops a
finished multicast packet of a lossy class whose drop flag is set, by handing its chain to
the walker without a group lookup. The congestion flags leave the unit as
``mc_congested``, one bit per class.

*Not built in this release:* the multicast backpressure cells themselves, which belong to
the link layer, and a counter of dropped multicast packets.

Egress reorder and reassembly (bvx_ero)
---------------------------------------

Reorder keeps a unicast and a multicast context per source adapter, 256 in all, each with
a window of 1,024 sequence numbers. The context number is the multicast flag above the
source number, so multicast contexts follow the unicast ones in every table. The context
table (``bvx_ero_context``) keeps in flops, per context, the synchronized flag, the
release point, a state (idle, release burst or search), the lowest waiting cell (offset,
deadline, expired flag and window bank) and a 32-bit summary with one bit per window word
that holds a waiting cell.

Window and occupancy
~~~~~~~~~~~~~~~~~~~~

An entry holds a waiting cell when two bitmaps differ. The arrival table is toggled only
by arrivals and the release table only by releases, so each is a read-modify-write with a
single writer. Both are kept in three copies, one per reader (arrival, release engine and
search), and every copy has one read and one write per cycle. Each reader forwards the
writes that its read could not see.

The slot of each waiting cell is stored in the window RAM at its context and sequence
number modulo 1,024. The window is split by sequence parity into two halves, so that a
release and a head probe can read in the same cycle, and each half is built from two
full-depth one-port banks with one entry per word. A read uses the bank that holds the
entry, and the arrival written in that cycle goes to the other bank of its half. The bank
of every entry is written into the arrival table word together with its arrival bit, so
the arrival table word is 64 bits wide and no live-bit table is needed. Readers learn the
bank before they read the window: the release engine from the words it keeps, the search
from the word it reads, and a burst start from the bank kept with the head of the context.
The bank of a waiting cell cannot change, because its entry is written only by an arrival
into an empty entry.

The descriptor and arrival time of a cell are stored per slot.

Arrival
~~~~~~~

The arrival pipeline (``bvx_ero_arrival``) reads the arrival and release words of a cell
in its first stage. In the second it classifies the cell against the release point after
any release of the same cycle, with the bitmap writes of the current and previous cycle
forwarded. A cell is stored, dropped, used to rebase an unsynchronized context, or found to
overrun the window. An overrun slides the window at once when no waiting cell can lie below
the target. That holds for an idle context whose lowest cell is above the target, for a
context in search whose target lies below what the search has already ruled out, and for
the context of the release burst when the target lies within the free run that the burst
has in its words. Otherwise the cell is held, which stops both stages and the timer clock
until the release point reaches the target. Because the input ready comes from flops, the
first stage flags a possible overrun a cycle early and closes the input.

Release and search
~~~~~~~~~~~~~~~~~~

A context is eligible when it is idle and its lowest waiting cell is at the release point,
has expired, or lies below an overrun target. The release engine (``bvx_ero_release``)
picks one by a registered round robin within 16 groups of 16 and a second round robin
among the group winners. It releases that cell, then continues on the same context, one
cell a cycle, while the next number is present in the current or the prefetched following
bitmap word. The window entry is read in the release cycle, before a later arrival one
window higher can reuse it.

At the first gap the engine hands the context to the search (``bvx_ero_search``) and picks
another context in the same cycle. The search never loops over the window and takes a
fixed number of stages:

1. Register the summary of the context.
2. Rotate it to the first word after the words already loaded, mask the words inside the
   window and register the first busy word.
3. Read that bitmap word from the registered address.
4. Take the first waiting cell of the word and queue a probe of its window entry and
   arrival time.

The summary may be sampled a cycle after the hand-off because no release touches a context
in search. The result is merged with any cell that arrived meanwhile, so a lower cell that
arrived during the search still becomes the head. From hand-off to head the search takes
the same number of cycles whatever the gap, plus any wait for a probe slot.

Skipped sequence numbers are counted per source in flops and reported to the credit
scheduler one per cycle by a two-level round robin like the release picker.

Multicast contexts
~~~~~~~~~~~~~~~~~~

A multicast context runs the same rules as a unicast one. Its gaps are normal, so its
skipped numbers are not passed to the skip report. Each multicast context has a 15-bit
counter of cycles in which it is idle, holds no head and sees no arrival in the second
arrival stage. When the counter reaches 16,384 the synchronized flag is cleared, and the
next cell rebases the context. An arrival in the same cycle keeps the flag set.

Timer clock
~~~~~~~~~~~

The timer clock is a 24-bit counter. It stops while a cell is held for an overrun, and
while ``timer_hold`` from the top level is high and a 16-bit stop budget is above zero.
The budget counts down in those cycles and is set back to ``ERO_STOP_LIMIT`` in any cycle
without ``timer_hold``. The overrun stall is not charged, because releases below the
target need no clock and it always ends.

Reassembly
~~~~~~~~~~

A released cell reads its descriptor, then its reassembly context (9,216 in one RAM: 8,192
unicast contexts by source, lane and class, then 1,024 multicast contexts by source and
class) in a one-stage read-modify-write that forwards the previous write. A first cell
opens a packet, a cell with the expected packet number and index is chained, and the last
cell hands the whole packet to an eight-entry FIFO. A cell that does not fit drops the
partial packet as one chain and the rest of its packet slot by slot. Releases stop while
the output FIFOs lack room for every cell already between the window read and reassembly.

Every context write also stamps the context with the timer clock, and a copy of the busy
flag and stamp is written to a second RAM. A walker reads one context of that copy per
cycle, so it visits every context within 9,216 cycles. When it finds a busy context whose
stamp is older than ``ERO_REASSEMBLY``, it stops and asks the release engine for a free
cycle. The timeout then enters the read-modify-write pipeline in place of a cell, checks
the context again with forwarding, and drops the partial packet as one chain. The context
is left in discard state with its packet number, so later cells of that packet are freed
without a second count. A walker result that a cell has made stale is harmless, because
the pipeline decides from the current context.

*Not built in this release:* restart.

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
flow at the head while it has quantum left. Every level is charged the credit size per
grant. A list whose flows have all been refused in turn is set aside until the next
append or a retry timer, so a strict list that waits for room cannot block the others.

Reservation and throttling
~~~~~~~~~~~~~~~~~~~~~~~~~~

The reservation unit (``bvx_ecs_reserve``) sums the reservation changes of both banks, in
total and per output queue, and compares occupancy plus reservation with the queue, slow
and stop thresholds. Above the slow threshold one attempt is made every four cycles, and
none above the stop threshold or while any link receive buffer asserts ``xoff``. Openings
are limited by the lower of the stop threshold and the buffer size.

*Not built in this release:* port shaping and the global cell shaper (``ECS_OVERSPEED`` is
not read), and multicast flows.

Egress port scheduler (bvx_eps)
-------------------------------

The port scheduler has a context per possible first lane. Each context selects a class by
strict priority or WRR in packets (``bvx_eps_class_select``), skipping paused classes,
and prefetches up to three packets. One pop per cycle is granted by round robin across
ports.

A context walks its packet one host beat at a time. A beat covers two 64-byte chunks,
which with 192-byte cells may lie in two slots. The context keeps the coming slots of its
packet in a four-entry list in flops and a beat waits until the slots it reads are there.
It fetches the second slot from the successor RAM, when the packet starts if possible,
and every later slot from the skip RAM of the output queues, using the slot two places
back. A fetched slot is registered before it becomes an address, and because each fetch
depends on a slot fetched two reads earlier, a context can still fetch one slot per cycle.
The successor and skip reads are each shared among contexts by a round robin.

The bank reads of a beat take three cycles and the beat enters a five-entry output FIFO.
Beats are shared among ports by an eight-way round robin over lanes, in which each lane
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
initialization because a RAM has no reset. The 176 event counters are 32-bit flop
registers. Each unit reports its events as registered pulses, the register block
registers them once more and then counts, so a counter includes an event in reads whose
setup phase is two cycles later.

The multicast group table (``bvx_reg_groups``) holds the adapter set of each group for the
dispatcher and the local lane set for the output queues, in two ``bvx_ram_1r1w`` tables
written whole from staging registers. A valid bit per group in flops, set while the
adapter set is not empty, answers the group check of host receive.

The host statistics (``bvx_reg_stats``, one instance per direction) tap the host buses at
the top level. A beat is counted in a 16-bit byte and 8-bit packet accumulator per lane
and class in flops, which can take a beat in every cycle. A walker visits one of the 64
entries per cycle, moves its accumulators into the 64-bit totals and clears them. The add
is split over two stages (low halves with carries, then high halves), and because the
walker comes back to an entry only after 64 cycles no forwarding is needed. The totals are
kept in a walker copy and a register-read copy, each a 64 x 128 register file. An entry
gathers at most 64 x 128 bytes between visits, so the accumulators never overflow.

The interrupt status has one sticky bit per cause. ``ERR_FIRST`` records the lowest cause
and the lowest link of the first event after a clear. The egress high-water mark follows
``total_slots`` of the egress status interface.

*Not built in this release:* the restart number is stored and not used, the event counters
are flops rather than a counter RAM, and there are no per-source reorder or credit event
counters.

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
Egress beat issue to output FIFO                     3       Two address registers, macro
Event to counter                                     2       Unit register, register block
===================================================  ======  ==================================

Bound checkers
--------------

Each checker is a separate module that binds itself to its unit. The checkers are listed
in ``rtl/bvx_checkers.f``, so any build that reads that list gets them.

=============================  ==============================================================
Checker                        Main assertions
=============================  ==============================================================
``bvx_hrx_checker``            Ready rule, every slot taken is written whole in the next
                               cycle, a good packet has a legal length and exactly the cells
                               it needs
``bvx_ibm_checker``            Slots allocated only when free and freed only when owned, free
                               plus owned is the slot count, offers and writes never in the
                               sub-bank being read, one refusal reason and none by a limit
                               for a lossless class, one report per service request, no FIFO
                               overflow, cell handshake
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
``bvx_eoq_checker``            Every slot allocated and released exactly once, and released
                               only after as many reads as its fanout or by the walker,
                               occupancy equals the owned count, enqueued cell counts match
                               the bytes, pops answered in the next cycle, hand-backs never
                               meet an enqueue
``bvx_eoq_alloc_checker``      A slot is given only from a sub-bank not being read, a freed
                               slot is neither free nor ready
``bvx_eoq_links_checker``      The transmit side reads only successor and skip entries written
                               for the cell now in the slot
``bvx_ero_checker``            Every slot leaves reorder exactly once, releases only inside
                               the window of a synchronized context, a burst releases at the
                               release point, input closed while a cell is held, a summary bit
                               names a busy word
``bvx_ecs_checker``            One outcome of each kind per cycle, one attempt in flight per
                               list, results return to the list that was tried, total
                               reservation within the buffer and never negative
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
``bvx_ibm``  Cell buffer macros, read latency 3              512        256 x 256       32,768
``bvx_ibm``  Cell next pointers, engine and walker copies    2          16,384 x 14     448
``bvx_ibm``  Packet list                                     1          16,384 x 102    1,632
``bvx_ibm``  Tail table                                      1          4,104 x 58      232
``bvx_ibm``  Dequeue totals, read copy                       1          4,104 x 30      120
``bvx_ibm``  Head table                                      1          4,104 x 236     946
``bvx_ibm``  First packet per sublist                        2          4,104 x 102     818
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
``bvx_eoq``  Cell buffer macros, read latency 3              256        256 x 256       16,384
``bvx_eoq``  Cell links, predecessors, skip links, walker    4          8,192 x 13      416
             links
``bvx_eoq``  Packet links per lane                           1          65,536 x 13     832
``bvx_eoq``  First-cell flags                                1          8,192 x 1       8
``bvx_eoq``  Read counts, slot kinds                          2          8,192 x 4       64
``bvx_eoq``  Packet descriptors                              1          8,192 x 59      472
``bvx_ero``  Arrival table with window banks, three copies   3          8,192 x 64      1,536
``bvx_ero``  Release table, three copies                     3          8,192 x 32      768
``bvx_ero``  Window, one-port, two banks per parity half     4          131,072 x 13    6,656
``bvx_ero``  Cell descriptors                                1          8,192 x 53      424
``bvx_ero``  Arrival times                                   1          8,192 x 24      192
``bvx_ero``  Reassembly contexts                             1          9,216 x 97      873
``bvx_ero``  Reassembly busy flags and stamps                1          9,216 x 25      225
``bvx_ecs``  Flow table banks                                2          4,096 x 332     2,656
``bvx_ecs``  Active-list next pointers                       1          8,192 x 7       56
``bvx_reg``  Port map copies                                 2          512 x 11        11
===========  ==============================================  =========  ==============  =======

The RAMs hold about 72,600 kbit, of which the two cell buffers take 49,152 kbit. Against
the memory budget of *Beaverton-XBAR architecture* (section Memory budget), the reorder
window takes both of its one-port banks, each 256 contexts by 1,024 entries of 13 bits
(a slot number needs no more), and there are 9,216 reassembly contexts as budgeted.

State that is read as a whole every cycle is kept in flops even where it is large. This
covers the token and pending bits of credit accounting (three vectors of about 4,100
bits), the 129 sequence counters of the sprayer, the reachability table, the reorder
context table with its summaries and skip counts, and the 176 counters.

Synthesis
---------

``make synth`` maps the full-size design onto ASAP7 and times it at 533 MHz. Yosys reads
the whole design with ``read_slang`` and keeps one module per unit instance. Each unit is
then synthesized and timed in a run of its own, and the figures of the units are added up.
The flat design is too large for one run in the time and memory of a shared build
machine. Only link 0 is synthesized, so multiply the link figures by 16 for the device.
The top-level glue (the reorder timer hold) is not synthesized.

For synthesis, ``syn/synth.sh`` swaps ``rtl/common/bvx_ram_1p.sv`` and
``rtl/common/bvx_regfile_1r1w.sv`` for the versions in ``syn/rtl``, which instantiate the
platform macros. Simulation, lint and ``make elab`` keep the behavioral wrappers. The macro
pins come from the platform LIB files, which Yosys reads as black boxes.

======================  ===================================================================
Wrapper                 Mapping
======================  ===================================================================
``bvx_ram_1p``          Tiles of one ``fakeram7`` shape, rows by depth and columns by width.
                        The shape with the smallest total footprint, including the 2 um
                        placement halo, is chosen per instance. A registered row select
                        steers the read data.
``bvx_regfile_1r1w``    One ``fakeregfile_64x64`` up to 64 entries, else one
                        ``fakeregfile_128x64``. Both have a separate read and write port in
                        their LIB files.
======================  ===================================================================

Note that the macro outputs are not held while a row is idle, unlike the read register of
the behavioral wrapper. This does not change the area or timing figures, but the
synthesized netlist of a unit is not meant for simulation.

Timing uses OpenSTA with the slow-corner (SS) RVT NLDM cells, the macro LIB files as they
are, an ideal clock of 1,876 ps on ``clk`` and no wire load. Data inputs have an input delay
of 0 and outputs an output delay of 0, so a path that crosses units is timed only up to the
port in each unit. ``rst_n`` is declared a false path. Reset reaches every control flop of
a unit from one port and is unbuffered before placement, so its delay there says nothing
about the layout. The layout flow buffers reset and times it with the other pins.

The script prints, per unit, the cell count, the area in square microns (cells and
macros), the macro count, the flop count, the worst slack, the total negative slack and
the number of failing endpoints, followed by the five worst paths of each unit. It fails
when a unit lacks the cell statistics or one of the timing sections.

The table gives the figures of a ``make synth`` run on an earlier state of this release,
before the last unit changes were merged, so they show where the design stands rather
than its final numbers. Since that run the link CRC-32 has been rewritten as one XOR tree
per output bit and has not been timed again. Area is in square microns and includes the
macros. Slack is in picoseconds. The link row is one link,
so multiply it by 16 for the device.

=====================  =======  ==========  ======  ======  ===========  =========
Unit                   Cells    Area        Macros  Flops   Worst slack  Failing
=====================  =======  ==========  ======  ======  ===========  =========
``bvx_hrx``            17,261   2,758       0       3,331   254          0
``bvx_dsp``            139,394  33,370      260     20,646  -3,280       2,083
``bvx_lnk``, one link  99,821   21,051      34      16,373  -1,179       134
``bvx_msg_merge``      12,323   1,440       0       598     1,132        0
``bvx_hlt``            16,457   2,358       0       2,784   1,382        0
``bvx_eps``            48,695   6,362       0       7,093   664          0
``bvx_ecs``            207,066  296,356     80      27,654  -1,341       18,594
``bvx_reg``            127,136  90,317      36      22,935  -12,926      12,993
=====================  =======  ==========  ======  ======  ===========  =========

``bvx_ibm``, ``bvx_vca``, ``bvx_eoq`` and ``bvx_ero`` have no figures yet.
Their runs did not finish in the time available, and the ``bvx_ibm`` run was stopped by
the machine running out of memory. The table therefore gives no device total.

The failing paths of the units that were timed are these:

* ``bvx_lnk``: the CRC-32 update of a 128-bit beat with its byte mask, from
  ``u_rx.beat`` to ``u_rx.crc_state``, is 63 cell stages deep and misses by about
  1,180 ps.
* ``bvx_dsp``: the path from ``u_ready.count`` through the class pick to the address of
  the ``u_ready.u_budget`` tiles takes about 1,580 ps of logic, and the address then
  drives 65 macro pins. It misses by 3,280 ps.
* ``bvx_ecs``: the path from ``u_sched.count`` to the address of the flow table tiles is
  69 cell stages deep and misses by 1,341 ps.
* ``bvx_reg``: the port map write decode, from ``cfg`` to the live-bank bits of
  ``u_groups.u_lanes``. This unit was mapped before buffering was added to the script, so
  its slack is dominated by nets with thousands of loads and does not measure the logic
  depth.
