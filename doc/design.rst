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

Each wrapper has a pin-flop mode (``PIN_FLOPS``), which a client turns on per instance.
The wrapper then registers the request and reaches the macros a cycle later, so every
macro pin is driven by a flop, and the read data comes one cycle later than the read
latency says. The contents a read returns do not change, because the writes reach the
macros in the order they were made. The two-bank table chooses both banks and moves the
live bit in the cycle of the request, so a read in the next cycle goes to the bank that
the write in flight is about to fill, and that write reaches its macro first. The address
select of the one-port macro and its row decode sit in front of the flops. A client that
turns the mode on takes the extra cycle in its own pipeline and forwards the writes it
would otherwise miss.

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

A flop with a synchronous reset clears only at the edge that samples ``rst_n`` low, so in
the first cycle of a reset the units still drive what they drove before it. The top level
therefore gates ``hrx_tready``, ``htx_tvalid``, ``link_tx_valid``, ``pause_out`` and ``irq``
with ``rst_n``, and the register block refuses an access whose access phase falls on that
edge. A reset of a single edge then behaves like a longer one at the ports.

==================  =========================================================  ==========
Unit                State filled or cleared                                    Cycles
==================  =========================================================  ==========
``bvx_ibm``         Tail, head and total tables (the free-slot maps reset      8,192
                    in one cycle)
``bvx_vca``         Every copy of every credit table, all rows at once         128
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

Each new cell is linked to the cell three places before it (cell *i* to cell *i* + 3), so
the buffer manager follows three interleaved chains and has two spare cycles for every
link read, which its registered link RAM pins need. The last cell of a packet gets no
link, because the buffer manager takes it from the tail slot of the packet end. A beat
that completes two cells therefore writes one link at most. The packet end carries the
head, second, third and tail slots.

The first beat also admits or refuses the packet from the flags of the buffer manager,
as described under its admission. A refused packet takes no slot, its remaining beats are
taken without being written, and its end carries the reason.

The port map is read on the first beat of every packet. The answer arrives in the next
cycle and is kept per lane, or used directly when the packet ends on its first beat.
The checks run in the cycle after the last beat, on registered copies of the context, and
the packet end reaches the buffer manager one cycle later, together with the drop events.
The packet event is registered from the last beat itself.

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
write, and the host never writes there. Every macro registers its pins, which moves the
host writes and the read at the macros by the same cycle, so they still never meet. The
read data is selected by the registered sub-bank number and lands in the engine four
cycles after the step.

=============  =====  ==========  ==================  ======  ==========================
RAM            Depth  Width       Macro or method     Count   Note
=============  =====  ==========  ==================  ======  ==========================
Cell buffer    256    2,048 bits  fakeram7_256x256    512     64 row sub-banks of 8
Cell links     16K    14 bits     ``bvx_ram_1r1w``    2       Engine and walker copies
Packet list    16K    116 bits    ``bvx_ram_1r1w``    1       Holds the tail slot too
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
by writer. The enqueue side owns the tail table (the tail packet of each of three
sublists, the sublist of the next append and the enqueued packet and cell totals) and keeps a read copy of the dequeue totals. The
service engine owns the head table and keeps a read copy of the enqueued totals.

The enqueue pipeline reads the tail entry and the dequeue-total copy in the cycle of the
packet end, and writes the tail entry and reports the append to credit accounting two
cycles later, because both tables register their macro pins. The tail entries written in
the two cycles before are forwarded, so packets for one queue can end in consecutive
cycles. The dequeue totals are taken from the service in progress on that queue, else
from its write-back in this cycle or one of the two before, else from the RAM copy, so
the append sees the dequeue side as of the start of the cycle.

Packets take the three sublists of a queue in turn. The tail entry and the head entry each
keep the sublist of their next packet, because a packet count modulo three is not a bit
select. A packet appended while its queue holds fewer than three packets, so that its
sublist is empty, is written to the first-packet table of its sublist. Any other packet is
written to a per-slot packet list at the head slot of the previous packet of its sublist.
The packet list registers its macro pins, so a read answers two cycles after it is made.
When packet *n* starts, the engine fetches packet *n* + 3 while *n* + 1 and *n* + 2 are
already known, which lets it start one single-cell packet per cycle. The answer is used
only when packet *n* + 3 had been appended by the cycle of the read. If it was appended in
that very cycle, the read missed the link, and the engine takes the descriptor from the
append instead. Once packet *n* has started, packet *n* + 3 goes to the first-packet
table, which the engine merges as it happens.

Service engine
~~~~~~~~~~~~~~

The dispatcher asks for a queue with a byte budget and a packet limit. The engine keeps up
to four requests waiting behind the active one, served in request order. A request
reads the head table, the three first-packet entries and the enqueued-total copy, which
answer two cycles later because their macro pins are registered. It then merges the
write-backs and appends of those two cycles, which the read missed, in the order they
happened. The engine accepts a request while at most three others are waiting or in the
table read, so that requests of one-cell services can follow each other every cycle.
Waiting and active services merge every append of their queue as it happens.

A request may name a queue that is already in the engine. It then waits like any other,
and its copy of the queue state is replaced whenever a service of that queue writes back,
including a write-back that met its table read. When it is next in line
as the service of its own queue ends, it takes that service's final state directly and
starts on the following cycle, so one queue can be served back to back with no idle
cycle. The write-back that is skipped this way is stale, and the following service of that
queue always writes back again before anything reads it.

A service that ends can still have packet-list reads of its last two starts in flight.
Its totals go to the enqueue side in the next cycle, while the head table is written a
cycle later, once both reads have landed and with the appends of that cycle merged. Each
read that lands goes to the active service if it serves the same queue (a follow-on, or a
later request of that queue that became active in between), and to the write-back of the
service that made it if that service has ended. Waiting services and the request in the
table read merge both write-back stages, the older one first.

The active service takes one step per cycle. It starts a packet, sends the next cell of
the packet in progress, or ends. A packet starts only while the budget is positive, the
packet limit is not used up and a packet is queued, and is then sent whole, so the budget
can go negative by less than one packet. A multicast queue also needs its class clear in
``mc_pause``, the multicast stop that the dispatcher uses. A service of a paused class
therefore ends at the next packet boundary, after no packet at all if it had not started
one, and its token comes back through credit accounting as after any service. Whether
another packet follows is decided at the last cell of the current one, so packets of one
service leave without a bubble. A packet
limit of zero means no limit. Such a service gives way at a packet boundary, after at
least one packet, as soon as another request waits, and before its byte or cell count
could wrap in the report. Its packet count saturates at 255. Credit accounting can add a
top-up to the budget of one service of a queue, the active one first, then the oldest
waiting one, then the one being loaded, then the one in the first cycle of the table read. Credit accounting must keep a budget and its
top-ups below 2^21 bytes, because the engine does not saturate the signed budget. The
engine registers a top-up and adds it in the next cycle, which a service that ends in that cycle loses, and so is a top-up for a queue
with no service in the engine. The active budget takes the packet length and the top-up
in one carry-save step ahead of a single adder, because the length arrives late from the
descriptor select.

The chain reader keeps up to three known next pointers and reads the pointer three cells
ahead over the interleaved links. Its link RAM registers its macro pins, so a read made
when cell *i* is issued answers two cycles later and is registered in time for cell *i* +
3. For the last cell of a packet it takes the tail slot from the packet descriptor
instead of a link, in the same cycle slot that a read would take. Cell data arrives four cycles after the
step in an eight-entry output queue, and a step is issued only while the queue has room
for every cell in flight. A slot is handed back in the cycle its data arrives. The service
report (bytes, cells and packets served, and whether the queue is empty) leaves after the
last cell of the service. Any append to the queue that meets the report on its way clears
its empty flag, so credit accounting never sees a stale one.

Dropped packets
~~~~~~~~~~~~~~~

A dropped packet end goes to a 16-entry FIFO of chains. The walker frees one chain at a
time, one slot a cycle, with its own copy of the cell-link RAM, written by the same link
writes as the engine's copy. Host receive stops taking beats while six or fewer
entries of the FIFO are free, which covers the packet ends already in its pipeline.

A packet refused by admission joins the same FIFO. Drops from host receive are delayed by
two cycles on their way there, so they line up with the refusals, which come two cycles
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
with a refusal flag, only for its count.

The own pause state is one flop per source lane and class, cleared at once for a class
that is not lossless. It is driven by a third count per source lane and class, the slots
held from the packet end. Host receive reports the last beat of every packet that it did
not refuse at the first beat (``end_valid``, lane, class and cells) in the same cycle,
with the cells counted before the slot grant of that beat, because the grant comes late.
The buffer manager adds them and compares the new count with XOFF and XON into the pause
flop, so pause rises in the cycle after the last beat. The same number travels with the
packet end (``packet_counted``) and is taken off again when the packet is dropped by host
receive or refused in the enqueue stage. These drops and the read-outs are summed per
source lane and class one cycle ahead, so the late path is one small add, a 15-bit add and
a compare. The path starts at the host beat in host receive and is not seen by a timing
run of the buffer manager alone.

VOQ credit accounting (bvx_vca)
-------------------------------

Credit accounting keeps running totals per queue in tables split by writer, updated by
four event lanes. The enqueue lane adds each appended packet to the queued totals. The
dequeue lane watches the cells leaving the buffer manager. It adds the bytes of every
packet to the dequeued total when its first cell is taken, and to the finished total when
its last cell is taken. The service-done lane adds the bytes of each finished service to
the served total, which therefore stands still while a service runs. The grant lane takes
the grant totals that are ahead and updates the credit total (granted bytes less what the
clamp removed). The balance is the credit total minus the dequeued total, so it is exact
while a service is still running, and a grant that arrives during a long service is
clamped against what the queue really holds. The served total feeds the backlog test, the
echo test and the top-ups. Flow status reports the finished total as the sent total,
however long the service runs.

==========  ==================  ===========================  ============================
Table       Writer              Copies (readers)             Contents
==========  ==================  ===========================  ============================
enqueued    enqueue lane        6 (enqueue, service done,    Queued bytes and cells,
                                grant, flow status, walker,  destination adapter and
                                token issue)                 lane, known flag
sent        service-done lane   6 (service done, grant,      Served bytes, the cells of
                                flow status, walker,         the same packets, and the
                                enqueue, token issue)        cycle stamp of the last drain
dequeued    dequeue lane        7 (every lane, token issue,  Bytes of every packet whose
                                walker, flow status)         first cell has left, and of
                                                             every packet whose last cell
                                                             has left, both with the
                                                             packets the flush dropped
granted     grant lane          2 (grant, flow status)       Granted bytes and echoed cells
credit      grant lane          6 (every lane, token issue,  Granted bytes less clamped
                                flow status, walker)         and aged bytes, and the
                                                             echoed cells
report      flow-status issue   1 (enqueue)                  Queued bytes at the last flow
                                                             status
stamp       flow-status issue   1 (walker)                   Cycle stamp of the last flow
                                                             status
base        grant lane          1 (flow status)              Offsets of the queued, cell
                                                             and credit totals since the
                                                             last peer restart
==========  ==================  ===========================  ============================

Each table is a ``bvx_vca_table`` with one copy per reader, all written together, so
every reader has its own read port. A copy is a grid of ``bvx_regfile_1r1w`` register
files (``fakeregfile_128x64``), 33 rows of 128 entries and one column for every 64 bits
of entry. Each register file has a read port and a write port of its own, so a copy needs
neither the second bank nor the live bits of the two-bank method. The queued totals share
an entry with the queue information, and the served totals with the drain stamp, because
each pair has a single writer. This saves five copies. After reset a table clears all rows
at once in 128 cycles.

A lane registers its event (s0), reads (s1), registers the operands (s2), and computes and
writes in s3. Every copy decodes the row of the next read queue, and of each write, into
an enable flop per row, and registers the word address and write data in one copy per
group of at most 16 macros. Every macro pin is then driven by a flop with no logic between,
because synthesis sees no load on a macro pin and leaves such a net unbuffered. The write
reaches the tiles one cycle after the lane. A table forwards the writes of the current
cycle and of the two cycles before at s1, since the copies had not yet made them when the
read was taken, and the write of the current cycle at s2 and s3. A lane therefore sees
every earlier write to its entry, whichever lane made it, and back-to-back events on one
queue need no stall. The grant lane charges a packet start of the same queue in the same
cycle before it clamps, so the balance is the same in every order of events. Each clamp
sum is written whole, so that it maps to one carry-save tree and one adder.

Tokens
~~~~~~

Each queue owns one eligibility token, held by credit accounting, waiting in the
dispatcher, or in service. A bit per queue in flops marks the tokens that credit
accounting holds. A lane that sees the token held and the queue eligible sets the queue
in a pending set. A multicast queue is eligible while it holds a packet. A unicast queue
is eligible while it holds a packet, its balance is positive and its echoed cells are
ahead of its served cells. While the token is held no service runs, so the served cells are
the cells of every packet started, and since an echo ends on a packet boundary this is
the echo rule of the protocol. When the enqueue and grant lanes would both release one
token in a cycle, the grant lane alone does. The service-done lane releases the token
again at once if the queue is still eligible. The enqueue and grant lanes and the walker
read the token bit of their queue at s2 and apply the token writes of that cycle to it,
so no decision at s3 waits on the read of the 4,104-bit vector.

The pending set is a 4,160-bit vector with a two-level round robin. The first level picks
one of 65 groups of 64 bits and is registered, the second picks a bit in that group, so
no cycle looks at more than 64 bits. The group word is selected and the picked bit
cleared straight from the one-hot grants, and the queue number is an OR of the grant
bits, because the index output of the arbiter is a priority chain. Each bit of the group
word and of both queue number fields is a balanced OR tree, written as generate loops,
because a loop that ORs into one variable is mapped as a chain. The pick is registered, reads its balance and
leaves four cycles after the pick as a token with that budget, capped at 64 bytes for each echoed cell not yet sent. The
service engine starts packets while its budget is positive, and every packet carries at
least 64 bytes per cell, so a service never starts a packet beyond the echo. The cap
costs services of large packets some length but needs no cell count in the engine. The
balance, the cap and the sign of their difference are formed as three sums side by side,
so the choice sits behind one carry chain.
Multicast queues get an unlimited budget.

A token that the service-done lane releases skips the pending set when the issue stage
is free in that cycle, and leaves with the balance that the lane has just read. This takes
five cycles off the loop of a queue that is served alone.

Credit that arrives while a service runs is sent to the service engine as a top-up, so
that a queue served alone keeps its service while credit flows. The allowance of a
service is the smaller of the credit total less the served bytes and 64 bytes per echoed
cell not yet served, and the served totals stand still while the service runs. A bit per
queue marks the unicast tokens whose budget has been read. When a grant message moves
the allowance of such a queue, the grant lane computes the allowance before and after
it at s3 and sends the difference two cycles later on ``bvx_topup_if``. The engine adds it
to the budget of the service of that queue, or drops it if no service of that queue is
in the engine, in which case the credit simply stays in the balance. No top-up is sent
while the done report of the queue is in the service-done lane, because the token could
leave again and be served before the top-up arrives, and would then count it twice.

Flow status
~~~~~~~~~~~

Flow status has a second pending set of the same kind. The enqueue lane sets it when the
queue becomes needy, when the queued bytes have grown by the status step since the last
flow status, and on any append under a positive balance. The service-done lane sets it
when a service leaves the balance at zero or below, and the grant lane on a clamp and on a
grant message that advances nothing while the balance is not positive. Both also set it
when they leave a queue with a packet, a positive balance and no echo for the head
packet, so that the destination raises the echo. The message is one
snapshot of all tables, read by the flow-status copies in one cycle, and its aged total is
the granted bytes minus the credit total. A queue that never held a packet sends nothing,
since its destination is not known. Picks start only while the eight-entry message FIFO
has room for every pick in flight.

A refresh walker visits one unicast queue per cycle, so a sweep takes 4,096 cycles. It
reads its own copies of the queued, credit, sent, dequeued and destination tables and a
table of 16-bit stamps of the cycle of each queue's last flow status. A queue with a
known destination that is needy or waits for an echo, and whose last flow status is at
least the refresh period of
``VCA_TIMERS`` old gets its flow status re-sent through the pending bitmap, as a fourth
setter beside the three lanes. The stamp wraps at 16 bits, so refresh periods above
about 61,000 cycles can miss a visit.

Credit aging
~~~~~~~~~~~~

The service-done lane writes the current 16-bit cycle stamp into an idle table whenever a
service leaves its queue empty. The walker also reads the idle stamp, the served total and
the dequeued total of the queue it visits. A queue that is empty, holds its token, has a
positive balance and drained at least the aging time of ``VCA_TIMERS`` ago is handed to
a three-entry aging queue.

A request enters the grant lane in a cycle without a grant message, so the credit table
keeps its single writer. The walker can find a queue due in every cycle, so when two
requests wait, the oldest takes the lane and the grant input is held for that cycle, so
no visit is lost. The grant lane checks every condition again at s2, on the state that s3
starts from, since a packet may have arrived since the visit, and then writes the credit
total down to the dequeued total at s3. The balance becomes zero, the aged total of the
next flow status grows by the old balance, and a flow status is queued. A queue whose
destination is not known ages without one. Aging thus comes first among the events of
its cycle. A packet appended to the queue in the same cycle finds a zero balance and asks
for credit with its own flow status. Every lane forwards the credit write at s3, so
judging at s2 keeps the write enable of the credit table a flop.

A grant that arrives after the queue drained is kept until the same deadline, because
the stamp is not moved by grants. Aging happens on the first walker visit at least the
aging time after the drain, so it comes up to one sweep (4,096 cycles) late. An aging
time of zero turns aging off.

Peer reset
~~~~~~~~~~

A restart request from the handshake unit is served by the refresh walker. From the queue
it visits next, the walker hands every queue whose destination is the restarting peer to
the aging queue as a restart request, for exactly one sweep of 4,096 visits. The grant lane
takes a restart like an aging request and writes three tables at s3: the credit total
becomes the dequeued total, so the balance is zero, the granted totals become zero, and a
base table records the served bytes, the served cells and the new credit total. Flow status
subtracts the bases from the queued, sent and queued-cell totals and adds the credit base
to the aged total, so the peer sees totals that start again while the tables keep running.
The echo is kept in the queue's own cell numbering (each grant adds the step of the echoed
total), so it needs no base. A restart also queues a flow status. When the sweep has ended
and the last request has left the grant lane, ``done`` pulses for one cycle, about 4,100
cycles after the request. The unit takes the next request once ``request`` has been low.

A token that waits in the pending set when a restart clears its balance is taken back at
issue, without a budget, because no lane would release it again.

Unreachable flush
~~~~~~~~~~~~~~~~~

The ``flush`` input of ``bvx_vca`` takes the flush vector of the dispatcher, the same one
that the buffer manager uses to drop the packets of flushed queues. A unicast queue that holds its token and a packet, and whose destination adapter has its
``flush`` bit set, is released by the walker, and the token leaves with an unlimited budget.
The service engine drops the packets of that service and reports them as served, with no
cell on the cell interface. The dequeue lane therefore never sees them, so the service-done
lane keeps the token while the served total is ahead of the dequeued total. The walker finds
such a queue at its next visit and hands the difference to the dequeue lane as a charge,
which enters in a cycle without a packet start or end and is added to the dequeued and the
finished total, because a dropped packet counts as sent. Until then flow status reports the
served total, which is ahead of the finished total only in that case. After the charge the balance holds the
debt of the dropped packets, and the enqueue and grant lanes do not release a token while
a charge is outstanding. The walker also releases any held token whose queue is eligible,
which serves a queue whose charge left it with credit. A service that began before the
flush can also drop packets, and the same charge covers them.

The checker bounds a balance below by minus one maximum packet. A restart that clears the
balance under a service in flight, a flush charge, and a token with an unlimited budget
(whose service can start packets without credit if the flush ends first) each relax that
bound for their queue. The bound is armed again once the queue has no service left from
that time (its next done, or a lane event while the token is at home) and its balance is
back within the bound.

Events
~~~~~~

Besides grants, stale grants, clamps and flow-status messages, credit accounting reports
each balance given up by aging (``VCA_AGED``) and each flow status requested by the refresh
walker (``VCA_REFRESH``). Four more events count the credit that moves outside grant
messages:

=====================  ==============================================================
Counter                Event in credit accounting
=====================  ==============================================================
``VCA_TOPUPS``         A top-up leaves on ``bvx_topup_if``
``VCA_ECHO_WAITS``     The service-done lane keeps a token of a queue that has packets
                       and a positive balance but no echo for its head packet, and the
                       service dropped nothing for a flush
``VCA_FLUSH_CHARGES``  A flush charge enters the dequeue lane
``VCA_RESTARTS``       The grant lane applies a restart request to a queue
=====================  ==============================================================

Each event is registered once in ``bvx_vca`` and can occur at most once per cycle, so the
counters of the register block count it exactly.

Ingress dispatcher and sprayer (bvx_dsp)
----------------------------------------

The dispatcher is split into service selection (``bvx_dsp_ready``), cell numbering and
spraying (``bvx_dsp_spray``), the flush detector (``bvx_dsp_flush``) and message spraying
(``bvx_dsp_ctl``).

Service selection
~~~~~~~~~~~~~~~~~

Tokens join a ready list per class. The first four tokens of a list, each with its budget,
are kept in flops, and the rest are linked through a 4,096-entry RAM whose entry for a
queue holds the token behind it. The head of the RAM part is kept in flops as well, so a
refill moves that head into the flops of its class and reads the entry behind it in the
same cycle. The refill is chosen one cycle ahead by a round robin over the classes with
room in flops and tokens in RAM (classes with fewer than two tokens in flops first), and a
class refilled in one cycle is skipped in the next, until its new RAM head has arrived.
Every RAM address therefore comes from a flop. A class can be popped in every cycle for
four pops and then in every second cycle, which is more than a queue service needs. The
eight multicast queues, one per class, wait in an eight-bit mask with their budgets in
flops.

The choice is made in one cycle from flops, at three levels that each use an instance of
``bvx_dsp_class``. A two-way deficit round robin splits service between unicast and
multicast, a class is chosen by strict priority or deficit round robin, and the head of
its list is served. The multicast classes are chosen among themselves by a third
instance with the same strict set and weights as unicast. The request, with the queue,
its budget and its packet limit, is written to a three-entry FIFO in the cycle of the
choice, which holds one request to leave, one to wait and one to arrive in every cycle.

A requester at each level is busy when it has a token to pop and away when its token is in
service or on its way back. A unicast class counts its services from pop to done, and a
multicast queue is marked from its pop to its done. The unicast counts, per class and in
all, have room for the 17 services that can be between a pop and its done, all of one class
at worst: three in the request FIFO, four waiting in the service engine or in its table
read, the active one, eight in the engine's output entries and one in the registered done
report. After a done that leaves a unicast
queue not empty, its class waits 32 cycles for the token, which covers the loop through
credit accounting, and the wait ends when a token of that class arrives. A token that does
not come back in that time (no credit or echo left) gives up its turn. A multicast token
always comes back while its queue holds a packet, but it can queue behind many unicast
tokens in credit accounting, so it is waited for without a limit. Busy and away requesters
are both eligible:

* The highest eligible strict requester takes the turn. While it is away nothing is
  popped at that level, so a strict class takes every service while it has packets and
  credit.
* Otherwise the busy weighted requesters with credit left take turns by round robin.
  When none of them has credit but an away one has, the unicast class level lends the
  turn to a busy weighted class that owes less than one quantum, again by round robin.
  Nothing is popped until the away requester is back only once every busy class owes a
  quantum or more. The multicast class level and the split do not lend, so there
  nothing is popped until that requester is back.
* A round ends when no eligible weighted requester has credit, and every eligible one is
  refilled by its quantum. Only a requester that is alone restarts from one quantum, so
  a long service neither stalls it nor leaves it a debt.

Lending keeps the unicast class level serving while it holds tokens. Without it, a class
whose queues get one packet per service keeps the turn through every token loop while it
still has credit, and the tokens of the other classes wait in their lists. With many
queues per class and short packets that idles the level in most cycles, which adds
latency to every class and costs host receive rate in the long credit loop. A borrowed
turn is charged like any other, so the debt comes off the later refills and the shares
hold over time. It is always bounded by the burst. The flag that allows it is whether one
quantum lifts the deficit above zero, which the deficit logic already works out from the
flops.

At the split, a kind is busy when its class level can pop and away when that level is
waiting for an away requester. While both kinds are eligible, multicast has one service
in flight at a time and unicast four, the requests that the engine holds waiting.
Services are charged only as their packets reach the sprayer, so more in flight would
overrun a share by whole services.

A multicast class is left out while its bit of ``mc_pause`` is set, so no new service of
that class is requested. A request made just before the stop can still reach the buffer
manager after it, so the service engine takes the same bits and starts no packet of a
paused class. A lossless multicast class is left out until it may start a packet on a
permit.

Deficits are charged with the packet length of every first cell taken from the buffer
manager, registered once, so a service is charged as it runs rather than when it ends. A
flushed packet sends no cell and is not charged. The deficit logic works out every outcome
(kept, refilled, restarted) with its sign from the flops, and the choice only selects one,
so no adder follows the arbiter. Round robin among the queues of a class follows from the
list order, because a served queue that is still eligible rejoins the tail.

The packet limit is the burst of ``ING_SCHED``, except for a queue that no other requester
could follow at any level: no other queue of its class has a token or a service open, and
no other class or kind has a token and credit for the next turn. Such a queue is asked for
with a limit of zero (no limit), so it keeps its service while credit flows and loses no
cycles to the token round trip. The engine ends the service at a packet boundary once
another request waits, and the levels push that request as soon as another requester takes
the turn (a higher strict class, or a class or kind that is owed because the served one has
spent its credit). A lossless multicast class is asked for one packet per permit.
The buffer manager serves one queue at a time, so the cells of a packet always leave back
to back and are never preempted by a higher class.

Numbering and spraying
~~~~~~~~~~~~~~~~~~~~~~

Cells from the buffer manager pass through one register stage and a two-entry FIFO into
one output stage. The first cell of a multicast packet reads the adapter set of its group
from the group table as it is taken. The answer comes a cycle later and waits in a
three-entry FIFO of its own until that cell leaves the cell FIFO. Later cells of the
packet reuse it, so a table write takes effect for packets whose first cell is taken
after it. On the way out of the FIFO, a
cell takes the next sequence number of its destination adapter from 128 counters in flops
(one more serves multicast), and the packet number of its first cell. The header is built
here, and the link adds ``xoff`` and the HEC.

In the output stage a deficit round robin in bytes picks one of the links that are
usable, reach the destination, are free of plane ``xoff`` and have room for a whole cell.
For a multicast cell a link reaches the destination when its adapter set holds every
active adapter of the group. A unicast cell also needs its peer to be open, and a
multicast cell every active adapter of its group. When none of the links has credit left,
only those links are refilled, by the wire size of the longest cell, so a link that is
masked or busy banks no credit.

A multicast cell that no usable link covers counts its cycles in the output stage. After
``DSP_HOLD_DOWN`` cycles it is discarded instead of sent, and so is every later cell of
its packet, which the stream delivers next. The drop is counted once per packet. The
whole stream waits behind the held cell, so the hold-down bounds how long a badly
configured group can stop unicast traffic.

Unreachable flush
~~~~~~~~~~~~~~~~~

``bvx_dsp_flush`` times every active adapter whose ``reachable`` bit is low, with a
17-bit count per adapter that a prescaler advances every 256 cycles. A count above
``DSP_FLUSH_HOLD`` in whole steps, rounded up, sets the adapter's flush bit, which drives ``flush`` of
``bvx_flush_if`` (no unit outside the dispatcher takes it in this release), and clears with the
count when the adapter is reachable again. An adapter that enters the flush is marked in
a 128-bit set that a pointer visits one adapter per cycle, so many adapters flushed in one
cycle (a failed plane) still count one event each. The sprayer discards a unicast cell for
a flushed adapter in its output stage, like the multicast drop, and keeps its sequence
number used.

Peer restart
~~~~~~~~~~~~

The dispatcher answers ``bvx_peer_reset_if`` in one cycle. In the first cycle of a
request it stops the FIFO and the output stage, clears the sequence counter of the
adapter and pulses ``done`` in the next cycle. A unicast cell for that adapter that waits
in the output stage takes sequence and packet number zero, and the counter moves to one,
so the peer sees the new numbering from its first cell. When a packet toward that
adapter is partly sent, the rest of it keeps packet number zero, and the peer drops it as
a partial packet. A unicast cell for a peer whose ``open`` bit is low waits in the output
stage and holds up the cells behind it, and so does a multicast cell while an active
adapter of its group is not open. That wait does not count toward ``DSP_HOLD_DOWN``,
because the links cover the group. The adapter itself is one of those adapters when its
own ports are in the group, so after its own reset its multicast to itself waits until
its own peer reset has run. A cell sent earlier would be freed unreported from its own
multicast window by that reset.

Messages
~~~~~~~~

Flow status, grants and permit messages have a lane each. Each lane has a two-entry input
FIFO and a held message, and picks a usable link that reaches the peer and has room, by
round robin. The grant and permit lanes avoid the link that the flow status took in the
same cycle and share one send, taking turns while both can go, so two messages at most
leave per cycle and the message counter needs no third pulse. An unreachable grant or
flow status is dropped rather than held, so it never blocks its lane. A grant is also
dropped while its peer is not ``open``. The check is made in the cycle in which the grant
would enter the link, because the link stamps the grant with the record of that cycle, and
a grant that the credit scheduler offered before the record changed still waits in the
lane. The peer reset that runs before the peer opens clears the flow the grant was charged
to. A permit message is
held for up to ``DSP_HOLD_DOWN`` cycles while no link reaches its peer, because at bring-up
a peer can ask the home before any reachability cell has named that peer. It holds up
only the permit messages behind it.

Lossless multicast permits
~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``MC_PERMIT`` [0] is set, the multicast queue of a lossless class joins the choice
only while ``available`` of its class is high in ``bvx_permit_if``, and its service asks
for exactly one packet. A pending bit per class is set when the queue is chosen and
cleared when the packet's permit is bound, and the class stays out of the choice while it
is set. The token can come back before the packet's first cell has left the sprayer, and
``available`` would then still show the permit that this packet is about to take. A
service that ends with no packet clears the bit as well. ``wanted`` is high for each
permit class whose token waits in the multicast mask.

The sprayer binds the permit when the packet's first cell leaves the output stage, sent
or dropped. The bind carries the class, the packet number (the multicast sequence number
of the first cell), the set of receivers, which are the adapters set both in the group's
adapter set and in ``ACTIVE_ADAPTERS``, and their number. The count is taken over two
cycles, as sixteen counts of eight bits and then a tree of adds, so ``bind_valid`` follows
the first cell by two cycles. A first cell that is dropped reaches nobody and binds with no
receivers, so its permit returns at once. A packet that loses later cells still reaches
its receivers in part, and their reassembly reports it as dropped.

The last cell of a permit packet is reported on ``last_valid`` one cycle after it leaves,
sent or dropped, so for a packet of one or two cells the report can come a cycle before
the bind or with it. The last cell of a packet whose first cell was dropped is not
reported. ``pending`` shows the pending bits to the permit unit, which keeps a permit
whose unbound hold ends while its packet is pending. ``cut`` of a class makes the output
stage drop every multicast cell of that class, and the dropping flag then carries the
drop to the packet's last cell, as for the hold-down. The permit unit lowers ``cut`` in
the cycle in which the last cell or the bind of the class is reported, so the next packet
of the class is never cut by a late ``cut``.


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
store and builds the header with the current local ``xoff``, the epoch and its HEC. The
receiver number is looked up in the restart records as a data cell enters the buffer and
kept per slot, and as a message enters the packer, which keeps it with the open cell and
its descriptor. The header stage only places it. A lookup at the cell start would give a
cell queued before a restart the new epoch with a sequence number of the old one. Stage two runs
the CRC-32 and fills the trailer. A beat is issued only while the four-entry output queue
has room for every beat in flight. While the link is flushed, queued data and control
cells are discarded at cell boundaries and counted.

A data header can wait behind beats that the PCS holds, so the plane's ``xoff`` is also
applied after the start. Until the header of a data cell reaches the head of the output
queue, no other cell starts behind it. If ``xoff`` is set in that time, the cell's beats
are dropped from both stages and the output queue, its slot is started again once
``xoff`` clears, and one idle cell is sent because the dropped header may have carried a
change of the local ``xoff``. A flush takes such a cell back in the same way, and it is then
discarded with the other queued cells. A slot is freed once its trailer is read and its
header has been offered. A cell is counted in ``LNK_CELLS_OUT`` as its header is first offered.

Both sides update the CRC-32 over a whole beat in one cycle with ``bvx_crc32_beat``. It
derives, at elaboration, the set of state and beat bits that feed each CRC bit from the
byte-serial update in the package, and builds each CRC bit as one XOR tree over that set.
The tree is eight XOR levels deep, where the byte-serial form left a chain of more than 40
gates in the receive beat register to CRC state path.

The control packer accepts one message a cycle into a 16-entry store. A restart message
from the handshake unit goes ahead of the dispatcher's message in the same cycle, and the
dispatcher sees ``msg_ready`` low on that link for that cycle. It keeps one open
cell at a time and closes it when a message for another destination arrives, when it
holds eight messages, or when the packing wait has passed. Closed cells wait as
descriptors in a four-entry FIFO, and the messages stay in the store until sent.

Receive
~~~~~~~

The receive side registers each PCS beat and steps a delineation state (hunt, header,
payload, trailer). In hunt every beat is tested as a header, and a good HEC with a length
of at most 256 bytes locks the state. A bad expected header returns to hunt. The CRC-32
is compared at the trailer, and the ``xoff`` of every good header is taken at once.

The epoch of a candidate header is compared with the restart record of its source beside
the HEC check, and the result is registered when the header is taken. A data cell of
another epoch is then not committed at its trailer and counts only as an epoch drop. In a
control cell the registered result drops each message beat other than a restart message
as it arrives, before the message store and the multicast pause staging.

A data cell is written beat by beat into a 64-cell receive buffer (a header RAM and 16
payload RAMs) and committed only at a good trailer, so a bad cell is dropped by not moving
the commit pointer. The number of committed cells is kept in its own register rather than
taken as the pointer difference, because the read enable of all 17 RAMs depends on it. Control messages are staged in a 16-entry store and committed the same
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
ready path, so one grant and one flow status pass per cycle. Restart messages take a third arbiter
and FIFO toward the handshake unit while the handshake is enabled, and permit messages a
fourth toward the permit unit while permits are enabled. Messages of other types, and
restart or permit messages while their unit is disabled, are discarded one per cycle and
counted.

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

Restart handshake (bvx_rst)
---------------------------

The handshake unit keeps its per-peer state in flops: the recorded number with its valid
bit, the complete bit, a reset-pending bit, and one answer-due and one request-due bit per
peer. The records go straight to all 16 links, which read them for the epoch of each cell
they send and receive.

A restart message from the merge is registered and applied in the next cycle. The unit
reads the record of its sender, decides new or stale from the 8-bit difference, and
writes the record, complete, reset-pending and answer-due bits of that peer in the same
cycle, so back-to-back messages from one peer need no forwarding. A refresh sets the
request-due bit of every active peer that is not complete.

The sender scans one group of 16 peers per cycle for a due message whose peer is not
under reset, taking the lowest candidate past the group's last choice, and moves to the
next group after every choice. This bounds the wait of any due peer to eight group visits
per message ahead of it, even when a short refresh interval keeps every bit set. The
chosen peer is held until a usable link that reaches it and whose packer has room is found
by round robin. The message is built as it leaves, from the record at that time, and is an
answer only if no request is due for the peer. The due bits are cleared as it leaves, so a
peer that comes under reset meanwhile is let go and served after the reset.

Peer resets run one at a time. A second scanner over the reset-pending bits starts the
next reset when none is active, clearing the peer's bit, so a new number during the reset
sets it again and the peer is reset once more afterwards. The unit raises ``request`` on
all four ``bvx_peer_reset_if`` instances with the adapter, lowers each request in the
cycle after its unit pulses ``done``, and ends the reset once all four have. The units and
what each resets are listed below.

=========  ==============================================================================
Unit       State reset for the peer
=========  ==============================================================================
vca        Totals of the VOQs toward the peer, restarted as if their packets had just
           been appended
dsp        Sequence counter toward the peer
ecs        Flows from the peer with their reservations
ero        Reorder contexts and partial packets from the peer
=========  ==============================================================================

``open`` is built from the flops without a register (complete and not pending or under
reset), and is all ones while the handshake is disabled. Clearing the enable clears every
record and due bit in one cycle, but a running peer reset still waits for its four done
pulses or its time limit, because the units hold their request state until then.

A 20-bit timer runs from the start of each reset and ends it at ``RESTART_LIMIT`` x 16
cycles with the units that have not answered marked late. A late unit gets no request
until its own ``done`` arrives, and that pulse is not counted for the reset then running.
Without this, a unit that finishes the abandoned reset after the time-out would be taken
as done for the next peer before it had started on it. The unit interfaces need no
change, because every unit already finishes a reset it has started whether or not the
request stays up. Each peer reset in the top-level restart tests took 4,102 cycles, set by
the credit accounting's sweep over its 4,096 unicast VOQs, so the reset value of 65,536 cycles
leaves a wide margin. The time-out event carries the adapter of the reset to the register
block, which raises interrupt cause 12 and keeps the adapter in the first-error record.

The checker asserts that at most one link takes a restart message per cycle and only one
that reaches the peer and has room, that no message leaves toward a peer under reset, that
``open`` implies a complete handshake, and that each request is held with its adapter
until its unit is done or the reset times out, and then falls. It also asserts that a late
unit is never asked.

Lossless multicast permits (bvx_mcp)
------------------------------------

The permit unit holds the home pool, the permits of the adapter as a source and the queue
of done reports from reassembly. It takes one permit message and sends one in every
cycle, and all of its state is in flops.

Input and loop
~~~~~~~~~~~~~~

A message for the adapter itself is never sent on a link. When the output register holds
one, it moves into a one-entry loop register, and the loop and the message merge then
take turns at the input. The input is registered and handled in the next cycle, and the
handling never stalls, so ``ready`` toward the merge is low only in a cycle in which the
loop has its turn. A message from the own adapter therefore follows the same rules, and
arrives in the same order, as one from a peer.

Times
~~~~~

An eight-bit counter gives a tick every 256 cycles to every permit time. Each time is a
down-counter with an on bit, loaded with the register value when it starts and turned off
when that value is zero. At a tick a running counter above zero counts down, and one at
zero ends, so a time of n ticks ends at the (n + 1)-th tick. A 16-bit free-running timer
repeats open asks as before.

Peer reset and flush
~~~~~~~~~~~~~~~~~~~~

The unit watches the dispatcher's ``bvx_peer_reset_if`` through an observer modport. A
request that rises, or that names another adapter than in the cycle before, gives a
one-cycle release pulse with the adapter. The release takes effect in the next cycle, well
before the dispatcher reports done, so the handshake unit needs no fifth done. The
flush vector is read from ``bvx_flush_if`` as it stands in each cycle.

Home (bvx_mcp_home)
~~~~~~~~~~~~~~~~~~~

For each class the home keeps a table of 15 permits in flops, each with an out bit, the
holder, a four-bit generation, a 16-bit lease counter and its on bit, and beside it a
128-bit set of the sources that asked and the source it gave to last. The free map is
the inverse of the out bits masked to the pool size, and the free count is its
population count, registered for ``MCP_FREE``. A give takes three stages:

1. Launch picks a class by round robin among the classes with a free permit, a source
   that asked and that the flush does not hold, and no give in flight. It registers that
   set twice, once whole and once masked to the sources above the last one given. Nothing
   launches during the reset wait.
2. Pick takes the lowest source of the masked set, or of the whole set when the masked
   one is empty. Each search finds the first of eight groups of 16 and the first source
   within every group side by side, so no 128-bit priority chain is built.
3. Commit takes the lowest free permit of the class, marks it out, records the source,
   advances the generation, starts the lease and writes the ``GIVE`` into a four-entry
   FIFO.

A launch waits while the FIFO and the two later stages hold four gives, so the FIFO never
overflows. A class can give every third cycle, and different classes in consecutive
cycles. An ask for a source whose give commits in the same cycle leaves its bit set, and
the source returns the second permit. A ``FREE`` is compared with all 15 permits of its
class at once. The end of a lease and a matching ``FREE`` of the same permit can meet in
a cycle, and the take-back is then not counted. A tick can end many leases, so the
take-backs of a tick are counted per class in the next cycle, added to a count owed and
sent to the register block one per cycle. A release pulse clears the source's ask bits and
loads the lease of each permit out to it with the source lease when that is shorter or the
lease was off. While permits are disabled, or the adapter is not the home, the table and
the sets are clear and the free count reads the pool size. The reset wait counts ticks
from reset in a saturating counter and compares it with ``MCP_HOME_LEASE``.

Source (bvx_mcp_source)
~~~~~~~~~~~~~~~~~~~~~~~

Each class has two slots and a spare register. A slot is empty, unbound, sending, leased or
returning, and holds the permit number and generation, a timer with its on bit, an
overtime bit (the unbound hold has ended and the send limit runs), a cut bit, the packet
number and a 128-bit set of the members that still owe a done report. A ``GIVE`` that
finds an open ask fills the lowest empty slot as unbound. One that finds no open ask fills
it as returning, or the spare register when both slots are taken, and a ``GIVE`` of a
number and generation that a slot already holds is dropped as a duplicate. A bind takes
the unbound slot, and a last cell moves the sending slot to leased or, when it comes
before the bind, is kept in a flag for the bind. A done message is compared with both
slots of its class at once and clears its member, and the release pulse and the flush
clear members in every slot. A leased slot with no member left, or whose lease ends,
becomes returning. An unbound slot whose unbound hold has ended becomes returning in the
first cycle in which the dispatcher has no packet pending for the class. Returning slots
and spare registers request a ``FREE`` with their number and generation, and the slot is
empty again when the output takes it. ``available`` is high for every class while permits
are disabled, and otherwise while the class has an unbound slot in its unbound hold.
Expiries and cuts of one tick are counted through a count owed, like the take-backs.

Output
~~~~~~

A round robin over four kinds (gives, done reports, frees, asks) loads the output
register, a round robin over the 24 returning slots and spare registers picks the free,
ordered slot by slot so that the low bits of the winner name the class, and a round robin
over classes picks the ask. The register drives ``message_out`` until it is taken, or moves
to the loop register. Done reports wait in a 128-entry FIFO, one entry for each permit that
can exist (15 per class in eight classes), since ``bvx_mc_done_if`` has no ready.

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

Every macro is on the pin-flop mode of ``bvx_ram_1p``. A beat read is registered once, and
the pin flops are the second register, which gives a read latency of three cycles. The
first register tells the allocator which sub-banks the macros read in the next cycle, and
the allocator never gives a slot in one of them, so a write never meets a read on a macro.
An admitted cell goes straight to the pin flops of its sub-bank and is written in the next
cycle.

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

Reassembly writes one link per cell into the successor table. Every table of
``bvx_eoq_links`` is on the pin-flop mode of ``bvx_ram_1r1w`` and answers two cycles after
the read, and a slot read from a table is registered before it becomes an address, so a
walk that reads one link at a time gets a slot only every third cycle. The unit therefore
also builds a skip table, which holds for each cell the slot two cells further on, and a
third table, which holds the slot three cells further on.

Each link is registered before it addresses the tables. A link from *b* to *c* reads the
first-cell flag of *b*, which admission wrote, and the entry of *b* in a table that holds
for each cell the cell before it, the cell two before it, and whether it has two
predecessors in its packet. Two cycles later the entry of *c* is written. The read misses
the entries written by the links of the two previous cycles, so those are forwarded. If
*b* is not a first cell, the skip entry of the cell before *b* is set to *c*, and if *b*
also has two predecessors, the third entry of the cell two before *b* is set to *c*. Both
writes are registered once more before they address their tables. A packet is handed over
in the cycle of its last link, and its skip and third entries are written at least one
cycle before the port scheduler can read them.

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
flops. Each queue is four linked lists that enqueue and pop use in turn, with the heads
and tails of all four in flops. The descriptor of each packet, with its fanout, is stored
at its head slot by the first copy and is shared by all copies, so a popped packet takes
its lane and class from the queue. The packet links are indexed by lane and head slot
(65,536 entries), because a multicast packet is linked into the queues of several lanes.
The descriptor and packet link tables are on the pin-flop mode of ``bvx_ram_1r1w``, and
every write to them is registered before it addresses them.

A pop is registered too and answers three cycles later (``POP_LATENCY`` in
``bvx_eoq_pkg``). The answer carries the descriptor and the successor of the head cell,
which the pop reads from the cell successor table, so the port scheduler gets the first two
slots of the packet. The packet link that the pop reads is written into the list head in
the cycle of the answer. Since the four lists are taken in turn, a list is popped at most
every fourth cycle, so back-to-back pops of one queue never use a head that is still on its
way from the table, and one queue can be popped every cycle. A packet appended behind the
head being popped in the same cycle is taken from the append, since the table would return
the old link.

The port scheduler may hand an unstarted packet back to the head of its queue when its
class is paused. The packet goes in front of the list before the one whose turn it is, and
that list becomes next. The port scheduler hands a packet back only while no pop of its
port is in flight, so the list head that the packet is linked to is current. Enqueues are
held in the cycle of a hand-back, because both write the packet link table.

Release
~~~~~~~

The port scheduler reports each slot once its last chunk has been read, one slot a cycle,
together with the number of ports that read the slot. The report is registered, and the
read count and kind tables, both on the pin-flop mode, are read in the next cycle. A slot
with one reader is freed when the read returns, four cycles after the report. For a slot
with more readers, the read count is a read-modify-write that forwards the writes of the
two previous cycles, which the read missed. The reader that brings the count to the number
of readers writes zero and frees the slot, so a free slot always holds zero and admission
never writes the table. The table is cleared after reset in 8,192 cycles.

A walker frees chains dropped by reassembly with its own copy of the chain links. A link
read takes two cycles and the walker registers the result before using it as an address,
so it frees one slot every third cycle, and it yields to the port scheduler. The walker
starts a chain one cycle after taking it, because the last link of the chain may still be
in its input register.

Multicast admission
~~~~~~~~~~~~~~~~~~~

A kind table written at admission holds the multicast flag and class of every slot, and
the release pipeline reads it with the read count, so a counter per class can follow the multicast slots from
the write of a cell to the release of its slot. Each counter is compared with the two
thresholds of ``EOQ_MC_ADMIT`` into registered flags. The replication stage drops a
finished multicast packet of a lossy class whose drop flag is set, by handing its chain to
the walker without a group lookup. The congestion flags leave the unit as
``mc_congested``, one bit per class.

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
search), and every copy has one read and one write per cycle. Every copy uses the pin-flop
mode of ``bvx_ram_1r1w``, which chooses the bank from the live bits of the registered
request address and registers the macro pins, so read data arrives two cycles after the
read. Each reader forwards the writes of those two cycles, the newer one last. The search
lends its copy to the release engine in every cycle in which it does not read.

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

One address drives all 64 macros of a window bank, so every bank uses the pin-flop mode of
``bvx_ram_1p``. It registers the read and write requests, address and data for one cycle
before the macros, with the row enables decoded ahead of their flops and a copy of every
other pin flop per group of 16 macros. Reads and writes take the same extra cycle, which
keeps their order on each bank, and the bank choices made in the request cycle stay
valid. A write takes the port from a read of the same bank. Window data arrives two cycles
after the release or probe that asked for it.

The window halves and the slot tables share one bank pair (``bvx_ero_banks``): two
one-port banks with registered pins, with the bank of each read carried to the output. The descriptor and arrival time of a cell are stored per slot in
``bvx_ero_table``, which adds a live bit per slot in flops to choose the banks. Its read
data arrives two cycles after the read.

Arrival
~~~~~~~

The arrival pipeline (``bvx_ero_arrival``) reads the arrival and release words of a cell
in its first stage, waits for them in a middle stage, and in the last stage classifies the
cell against the release point after any release of the same cycle, with the bitmap writes
of the two previous cycles forwarded. A cell therefore reaches the context three cycles
after its handshake.

The release of the same cycle is decided late, from the bitmap words of the release engine.
The last stage therefore classifies the cell three times from flops, once for each release
that can touch its context: none, the next cell of the burst, or the head of the staged
start. The release decision only chooses among the three outcomes. The context table
takes all three as well, places the cell against the head of its context for each, and
chooses late in the same way. For the same reason the stage does not forward the
released-bank write of its own cycle. The only released bit in that write that the stage
has not seen is that of a release in the previous cycle whose write was put off by a cycle
(the head of a start, or a burst cell in the word after the head). The engine keeps that
release in flops, and the stage applies its bit to the word.

A cell is stored, dropped, used to rebase an unsynchronized context, or found to overrun
the window. An overrun slides the window at once when no waiting cell can lie below
the target. That holds for an idle context whose lowest cell is above the target, for a
context in search whose target lies below what the search has already ruled out, and for
the context of the release burst when no cell waits in the words that the burst keeps
between its release point and the target, short of the last position of those words. The
burst hands its waiting cells to the stage, which masks them for each case with a mask
built from flops. Otherwise the cell is held, which stops every stage and the timer clock
until the release point reaches the target. Because the input ready comes from flops, the
middle stage flags a possible overrun a cycle early and closes the input. The word of the
middle cell arrives in the first held cycle and is kept, with every later write applied,
until the cell moves on, while the first stage reads its word again in every held cycle.
After a hold the cells behind it reach the context in consecutive cycles.

Release and search
~~~~~~~~~~~~~~~~~~

A context is eligible when it is idle and its lowest waiting cell is at the release point,
has expired, or lies below an overrun target. The overrun mark is registered, so a head
below a new target becomes eligible a cycle after the target is set. The mark cannot free
a head early, since the context is in a burst when its release point reaches the target.
The release engine (``bvx_ero_release``) picks one by a registered round robin within 16
groups of 16 and a second round robin among the groups. Each group registers two offers,
the first and the second context from its pointer, both found side by side from the
request and the pointer. The group level also takes heads whose
deadline the clock reaches three cycles ahead, and the second level heads that expire
within two cycles, so an expired head still leaves in the cycle its timeout expires.

The group level also takes a context whose head becomes eligible in the next cycle through
a search result or an arrival. The arrival stage flags a cell that lands at the release
point of an idle context from the release point before the release of its cycle. Of the
idle contexts only the staged start can be released in that cycle, and the staged start is
left out of the group request, so the flag stays clear of the release decision.

The second round robin chooses a start two cycles ahead and registers the context with its
first sequence number (the pick). In the next cycle the pick moves to a second register
(the staged start), which also takes the skip and bank of its context, and the engine
reads the head word of the pick on the search copy and the word after it on its own copy.
A staged start that begins a burst therefore has both words in the cycle after it. The
choice is computed twice, once as if the current cycle starts nothing and once as if it
starts the staged context, and only the final mux waits for the start decision. A staged
start begins only if its head word was read, it is still eligible and, in the two cycles
since it was chosen, no arrival became the head of its context and no window move touched
it, because either changes its numbers.

A group shows its first offer unless that context is the pick or can no longer be chosen,
and its second offer otherwise. When the cycle starts the staged context, neither shown
offer may be that context either. The staged context is left out of the request from which
the offers of the next cycle are registered, because it either starts or is dropped in that
cycle. After a start the group therefore offers two contexts that are not on their way yet,
so one group of contexts can keep the staged register filled through several short bursts
in a row, which is the usual case when few sources send. When no group offers a context
other than the pick, the pick is chosen again if it is still eligible and its numbers are
unchanged, so a single eligible context is staged in every cycle.

A group pointer moves a cycle after the start it follows, and only past a start of the
group's first offer, because the pick and the staged start advance in every cycle and a
start of the second offer would otherwise skip the first. A group pointer also moves past a
first offer that is neither eligible nor due within two cycles. In the same way the second
round robin moves past the group of a staged start that is no longer eligible, a cycle
later. Both cases arise while the timers stop, because a head offered or chosen ahead of
its timeout does not become eligible then. A group that kept its turn would hold back a
head below an overrun target, and the timers run again only after that head leaves. Every
priority pick takes the lowest bit of a one-hot word through an OR tree.

The engine releases the head of a start, then continues on the same context, one cell a
cycle, while the next number is present in the current or the following bitmap word. Each
word the engine looks at (the current word, the following word and the word at the release
position) is built in one AND-OR level from its possible sources: the read data of either
copy, the writes of the last two cycles and the kept words. The choice of source is made
from flops, so the read data reaches the release decision through a few gates only. It
reads the word after the current one as soon as the current one is loaded, and before any
head read once the burst is within two cells of the end of its word. A following word is
kept only while it is the word after the current one. Otherwise a second read of the word
that the burst has just entered would stand for the following word, no read would follow,
and the burst would wait for good at the end of that word. The released bit of
the head is written back with its own word in the cycle after the start. When the next cell
lies in the word after the head, the burst still releases it in that cycle, and the write of
that word follows a cycle later, either with the next release in the same word or alone.
The arrival stage leaves out a cell released in its own cycle and takes the writes of later
cycles, and no search reads a context in a burst, so every reader sees the late write in
time. The window entry is read in the release cycle, before a later arrival one window
higher can reuse it. A probe that found its window half taken by releases in two cycles in
a row holds back only releases on that half in the next cycle. A burst alternates the
halves, so a probe seldom waits twice, and the first cell of a new burst is not held back
by a probe that waited only for the last cell of the burst before.

At the first gap the engine hands the context to the search (``bvx_ero_search``) and picks
another context in the same cycle. The search never loops over the window and takes a
fixed number of stages:

1. Register the summary of the context.
2. Rotate it to the first word after the words already loaded, mask the words inside the
   window and register the first busy word.
3. Read that bitmap word from the registered address.
4. Wait for the word.
5. Take the first waiting cell of the word and queue a probe of its window entry and
   arrival time.

The summary may be sampled a cycle after the hand-off because no release touches a context
in search. The result is merged with any cell that arrived meanwhile, so a lower cell that
arrived during the search still becomes the head. From hand-off to head the search takes
the same number of cycles whatever the gap, plus any wait for a probe slot.

Skipped sequence numbers are counted per source in flops and reported to the credit
scheduler one per cycle by a two-level round robin like the release picker. The numbers
skipped by a release or a window move are registered and added a cycle later.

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
target need no clock and it always ends. The next three clock values are kept in flops,
and every head deadline is compared with the clock and with each of them, so that the
stop of the clock only chooses among the results.

Reassembly
~~~~~~~~~~

A released cell reads its descriptor, is registered, and then reads its reassembly context
(9,216 in one RAM: 8,192 unicast contexts by source, lane and class, then 1,024 multicast
contexts by source and class) in a read-modify-write. The read answers two cycles later,
because the context table registers its macro pins, so the writes of the two cycles before
are forwarded. A first cell
opens a packet, a cell with the expected packet number and index is chained, and the last
cell hands the whole packet to an eight-entry FIFO. A cell that does not fit drops the
partial packet as one chain and the rest of its packet slot by slot. The packet and chain
FIFOs hold 16 entries each, and releases stop while either holds more than six, which
leaves room for every cell between the release decision and reassembly and for a timeout.

Every context write also stamps the context with the timer clock, and a copy of the busy
flag and stamp is written to a second RAM. A walker reads one context of that copy per
cycle, so it visits every context within 9,216 cycles. When it finds a busy context whose
stamp is older than ``ERO_REASSEMBLY``, it stops and asks the release engine for a free
cycle. A timeout or a restart of a context enters the read-modify-write pipeline only
while the chain FIFO has three free entries, one for itself and one for each cell already
in the read. The timeout checks the context again with forwarding and drops the partial
packet as one chain. The context
is left in discard state with its packet number, so later cells of that packet are freed
without a second count. A walker result that a cell has made stale is harmless, because
the pipeline decides from the current context.

Statistics per source
~~~~~~~~~~~~~~~~~~~~~

The late, skipped, timed-out and overrun events are counted per source in
``bvx_ero_stats``, which is laid out like the host statistics. The events are registered
once and added into an 8-bit near count per source and event in flops, since every kind
has at most one event per cycle. A walker visits one source per cycle, so each near count
is drained every 128 cycles, long before it can overflow. The drained counts are added to
the 64-bit totals in two stages (low halves with carries, then high halves). The totals
sit in a walker copy and a register-read copy, each a 128 x 256 ``bvx_ram_1r1w``, and the
walker clears both before ``run``. The register block reads the second copy through a
``bvx_table_if`` and selects the event one cycle later.

The skipped count takes the one-per-cycle skip report, so it matches ``ERO_SKIPPED``
exactly. A timed-out event is a release that starts a context past a gap while the
context is not held by an overrun target, which is the expired case of the release rule.

Peer restart
~~~~~~~~~~~~

``bvx_ero_restart`` takes the ``peer_reset`` request of the restart handshake, one peer at a
time. It first flushes both reorder contexts of the peer. While the flush runs, the arrival
stage drops new cells of the peer as late, and the context table makes each of its waiting
heads eligible at once, so the release engine empties the window in sequence order through
the usual bursts and searches. Every release carries a flag that its context was flushing,
and reassembly frees each flagged cell on its own without touching a context. These
releases report no skipped numbers and no timeouts. A cell released before the flush began
carries no flag and is reassembled as usual, even when it reaches reassembly during the
flush, so a packet released whole is delivered and a partial one is freed with its
context below.
A cell already held for an overrun is stored and flushed like the others, which keeps the
overrun stall intact.

Once both contexts are idle with no head and no held cell, and eight more cycles have let
every cell released before pass reassembly, their synchronized flags are cleared and the 72
reassembly contexts of the peer (64 unicast, 8 multicast) are reset one per cycle through
the timeout slot of the reassembly pipeline, which claims the free cycles from the release
engine. A busy context frees its partial packet as one chain and counts it in
``ERO_PACKET_DROPS``, and every context ends idle, not in discard state, because the peer
numbers its packets from zero again. ``done`` is then high for one cycle. A restart of a
peer with nothing waiting takes about 80 cycles.

Lossless multicast reports
~~~~~~~~~~~~~~~~~~~~~~~~~~

The reassembly stage names up to two packets of its context in a cycle: the partial packet
it drops and the packet of the current cell when that cell completes it or shows that it
lost cells. A first cell that meets a partial packet, and a cell of a new packet that
meets a partial one, name both. A timeout or a restart takes its source and class from the
context address. ``bvx_ero_done`` keeps the multicast packets of lossless classes while
``mc_permit_enable`` is set, older first, in a 32-entry queue in flops and drives one a
cycle onto ``mc_done``, which has no ready. Releases stop while fewer than 20 entries are
free, two for every cell between the release decision and reassembly.

Egress credit scheduler (bvx_ecs)
---------------------------------

Flow table
~~~~~~~~~~

The credit scheduler keeps 8,192 flows (lane, class and source) in four RAM banks chosen
by the two low source bits. An entry holds the reported, arrived and written-off totals and the
write-off mark, and the credit fields (granted bytes, echoed cells, credit slots,
reservation, bytes taken in this opening, source deficit, open and listed flags).

Each bank runs one operation a cycle. Admission arrivals wait in a four-entry arrival
queue per bank (``bvx_ecs_arrivals``), and a cell of the same flow as the newest entry is
added to that entry, up to 16 cells, so one operation can apply several arrivals. A grant
attempt, a flow status and a walker visit each go to the bank of their own flow, so they run
in one cycle when they fall in different free banks, and the oldest queued arrival takes a
bank that none of them wants. Flow status alternates with grant attempts
that want the same bank. The walker takes only a bank that nothing else wants, unless its
visit has waited 255 cycles, because at the reset refresh period (8,192 cycles) a sweep of
8,192 flows would otherwise take every free slot ahead of flow status. A sweep therefore
takes longer than the refresh period under load, which delays write-offs and polls but
changes no rule.

An arrival queue goes ahead of everything else in its bank once it holds three entries,
once its oldest entry has waited 15 cycles, and throughout a peer reset, and a peer reset
comes next. Without the queue, one flow of one-cell packets at one cell per cycle took its
bank in every cycle and left no room for its own flow status and grants. While an arrival
waits, its cell is counted both in the buffer occupancy and in its flow's reservation, so
the room check is only more cautious. The bound of 15 cycles keeps that delay far below
the write-off time.

The flow table of each bank uses the pin-flop mode of ``bvx_ram_1r1w``. The chosen
operation goes straight into the pin flops of the wrapper, which choose the RAM bank from
the live bits there, and waits in stage zero while its read is in the flops. Every macro
pin is therefore driven by a flop. Each bank has its own eight-entry grant message FIFO, which
takes new work only while it has room for every operation in the pipeline, and the
heads are offered on ``grant_out`` in turn.

Sparse flows set the number of banks. With 127 sources sending 256-byte packets to eight
ports and eight classes, almost every packet finds its flow closed and costs a flow status,
an arrival, a grant attempt and the flow status of its aged credit. At 400 Gb/s that is
about 0.65 flow statuses, 0.7 arrivals and 0.3 attempts a cycle. Two banks would leave flow
status waiting in every cycle, backed up into the link message stores, which then drop
messages (grants toward credit accounting among them). A lost flow status waits for the
refresh of its source (8,192 cycles at reset), and a lost grant for a poll of the walker.
With four banks the walker takes most of the cycles that this traffic leaves free.

A bank reads its entry, updates the report fields in stage one, and updates the credit
fields and writes the whole entry in stage two. A read does not see the write made in the
cycle it enters the pin flops or later. Stage one therefore forwards the entry that stage
two is writing and the two written before, and stage two forwards the credit fields of the
three previous writes, so operations on one flow in consecutive cycles see each other.
Each stage takes its forwarding choice from address compares made a stage earlier and
registered, so no compare sits in front of its arithmetic. Stage three registers the outcome for the grant FIFO, the active lists and
the reservation totals.

Grants follow the rules of the protocol document. The room check compares the new
reservation with the room plus the flow's own reservation minus the changes still being
added, so no subtraction follows a minimum. The new reservation fits when either operand
of its minimum fits, and the bytes and cells that the flow is expected to bring are sized
for both outcomes of the grant side by side, so the grant decision only chooses at the end. The slots of a maximum packet come from a
multiply by a constant rather than a divide. A walker visits every flow once per refresh
period for write-off and polls, and the write-off time is the skew timeout on a clock
that stops with the reorder timers.

Hierarchy
~~~~~~~~~

Active flows wait in 64 lists, one per output queue, linked through an 8,192-entry
next-pointer RAM with head, tail and count in flops, and each list has at most one attempt
in flight. The class level picks a list per lane by strict priority or deficit round robin
and is registered, and the port level picks a lane the same way in the next cycle. The port
pick is held in a register until its bank takes it. A list is busy from its pick until its
outcome returns. A strict class with work keeps every pick of its lane, and while its list
is busy the lane makes no pick rather than serve a weighted class. A strict port whose
bucket is open keeps every pick in the same way while its class pick is held or one of its
lists with work is busy. The class level already counts a list whose attempt is in stage
one of the flow table and the port level one whose attempt is in stage two, so one list
gets an attempt every four cycles. Such a pick waits in the register for the outcome, which
reaches the lists in the next cycle, and then names the head that the outcome leaves. It is
dropped if the outcome empties the list. The held pick keeps a copy of the successor of its
head (``head_next`` of its list) in a register, so the outcome only steers a two-way select
in front of the bank choice. The next-pointer RAM also uses the pin-flop mode, and the
successor of an issued head returns two cycles after the issue, still ahead of the outcome.
An attempt taken in the cycle of a rotation that leaves two flows reads the next pointer
that the rotation writes, so that write is forwarded to it.

Class and port deficits are charged the credit size when a list is picked, so that the
next pick already sees the attempts in flight. The credit is given back when the attempt
grants nothing (the flow had no demand, was refused or was passed over) or the held pick is
dropped.

Every weighted child gets its quantum in a refill, which comes when at least one weighted
child can be picked and none that can has a positive deficit. A refill adds each quantum
doubled as many times as it takes the largest quantum among the weighted children with flows
to reach a quarter of the credit size. Every child of the level is doubled alike, so the
shares keep the ratios of the quanta, and a child with a quantum of a few bytes is not held to
a few bytes a cycle when no other child needs the refills. A quarter of a credit per refill
keeps up with a list, which gets an attempt every four cycles. The doublings are registered
from the children with flows, and the refilled quanta a cycle later. A class or port
quantum of zero counts as one byte, so a child programmed with zero is still refilled.

A child whose lists are all set aside (see below) keeps its deficit and takes every refill,
but it neither holds one back nor starts one. The rounds it sits out while its flows yield
therefore still count for it, and it takes the picks it missed as soon as a grant brings it
back. Clearing its deficit instead, while the others are refilled without it, leaves a child
well short of its quantum when its flows often reach ``ECS_FLOW_QUOTA``. Refills stop at
65,536 bytes, a quarter of the deficit range, so a child that stays set aside cannot wrap.
Note that a child can then take up to that many bytes of picks in a row when it comes back.
A deficit is cleared only when its child has no flows, its output queue or port is closed,
or it is strict.

The source level is the list order, with a per-flow deficit in the flow table that keeps a
flow at the head while it has quantum left. Stage one looks up the quantum and strict bit of
the source in ``ECS_SOURCE``, and a source quantum of zero in ``ECS_SCHED`` counts as one
byte. An attempt on a weighted flow whose deficit is not positive grants nothing. It adds
the quantum to the deficit and sends the flow to the back of the list. Each pass costs an
attempt of the list and is not counted as a refusal.

Each grant charges a source the highest power of two in the largest quantum among the
weighted flows of its list, or the credit size if that is smaller. Every flow of the list is
charged alike, so the shares keep the ratios of the quanta, and the flow with the largest
quantum is never passed over. A flow alone in its list is therefore granted at every attempt,
whatever its quantum. Each list keeps its charge as a shift of the credit size in flops,
which stage one looks up. Stage two works out the shift that a flow's own quantum calls for
(the doublings that lift it to the credit) and returns it with the outcome or the append. A
smaller shift takes effect at once. A full turn of the list, counted in outcomes that move
its head, sets the shift to the smallest one that the turn returned, so the charge falls
within two turns after the flow with the largest quantum leaves. A deficit that a larger
charge left below the present floor (minus the charge) is raised to that floor when the flow
is passed over, because its list no longer waits for the rounds that would have refilled it.

A strict flow is appended at the head of its list and is kept there after every grant. The
append waits while the list is busy, because an outcome always applies to the head. A list
turns busy only in the cycle after its pick, so a strict flow appended in the cycle of the
pick goes ahead of the picked head, and the held pick takes the strict flow instead. A list
whose flows have all been refused in turn is set aside until the next append or a retry
timer, so a strict list that waits for room cannot block the others. A list of a weighted
class on a weighted port is also tried again after every grant, because a flow that made it
yield its quota while waiting to open may just have opened.

A flow that closed after it reached ``ECS_FLOW_QUOTA`` keeps its count of bytes taken. Its
next attempt while another flow waits to open is refused and clears the count. Without
this, grants that only repay the overdraft of its last packet can come ahead of the
waiting flow's opening.

Reservation and throttling
~~~~~~~~~~~~~~~~~~~~~~~~~~

The reservation unit (``bvx_ecs_reserve``) sums the reservation changes of every bank, in
total and per output queue, and compares occupancy plus reservation with the queue, slow
and stop thresholds. Above the slow threshold one attempt is made every four cycles, and
none above the stop threshold. The number of link receive buffers asserting ``xoff`` is
counted each cycle and compared with the two levels of ``ECS_LINK_THROTTLE``. Openings
are limited by the lower of the stop threshold and the buffer size.

The growth that the banks report in a cycle is not yet in the room, so each room check
takes it off. Only a grant or an echo raise grows a reservation, and at most one of each is
made a cycle, so each bank reports the two kinds of growth apart and the unit ORs them
across the banks instead of summing four values in front of the check.

While ``MC_PERMIT`` enables permits, the permit slots (the pool size times the classes
set in ``LOSSLESS`` times the slots of one maximum packet) are taken off both limits. The
product is formed in two registered steps from the configuration and the difference is
registered ahead of the room, so the room sum keeps its length. The slots stay held while
permits are enabled, even when no lossless multicast is in flight.

Shapers
~~~~~~~

Both shapers are charged with what the grants will bring, not with the credit they carry.
A flow entry keeps the bytes and cells that the flow is expected to bring and that the
shapers have already been charged for. The expected bytes are the smaller of the credit
not yet spent (granted less reported aged, arrived and written-off bytes) and the bytes
reported queued that have not arrived. Every operation on the flow recomputes them, and
the change plus the bytes of an arriving cell is charged to the port's bucket three
cycles later. A grant to a flow with a deep queue is therefore charged one credit, a grant
to a sparse flow only the packet it waits for, and a source that spends leftover credit
on a new packet is charged when its flow status reports the packet. Aged and written-off
bytes come back as a refund. Bytes that a source sends beyond its credit (the last packet
may overdraw it) are charged when they arrive.

The expected cells follow the same rule. When the credit covers everything reported
queued, they are the reported cells not yet arrived. Otherwise each grant adds the cells
of one credit at the flow's density (``step_charge``), capped by the cells not yet
arrived. A flow status stores that density in the flow entry as one of nine steps from 64
to 256 bytes per cell, rounded down, so the estimate is high by at most a quarter.

Each possible first lane has a token bucket (``bvx_ecs_shaper``) that the port level checks
before it picks the lane. The bucket holds tokens in 1/65,536 byte, so the rate is exact to
a few parts per million. A port that is not rated in ``ECS_PORT_RATE`` fills at its share
of the host transmit bus (16 bytes per cycle per lane, 68.2 Gb/s) times
``ECS_OVERSPEED``/16. The bucket is 32 credits deep, so the tokens of a short gap in demand
are not lost. A bucket found above that depth, after a refund or after the credit size is
lowered, is cut back to it. A lane whose bucket is empty drops out of the port round and
rejoins it with no deficit. The bucket may run into debt by the attempts in flight and by
charges that no grant precedes (leftover credit and overdrafts). Those are bounded by the
reservations, so the 40-bit count cannot wrap.

The global cell shaper gains one cell per cycle, the rate of egress admission, up to 128
cells, and holds every grant while it is below zero. Charges reach it from several banks in
the same cycle and are summed first.

The stored density also sizes the reservation. A grant adds the cells of one credit at the
flow's density, where it used to add one slot per 64 bytes, and every arriving cell frees
one slot. With 256-byte cells and 2,048-byte credits the old rule grew a long-open flow by
24 slots a grant until its reservation reached the stop threshold and held every grant.

Peer restart
~~~~~~~~~~~~

A peer reset request (``bvx_peer_reset_if``) clears the 64 flows of the adapter, one a
cycle, as a walker operation with a clear flag in the bank of the adapter's low bits. It
waits until the arrival queue of that bank is empty, which the reset hurries by putting the
queue ahead of other work, and goes ahead of every other operation there.
The clear zeroes the report and credit fields, so the reservation, the waiting count and
the shaper expectations are released through the usual change outputs. The listed flag is
kept, because the flow may still be linked in its list. Its next attempt finds it inactive
and removes it, or grants it if the peer has reported new need meanwhile. Five cycles
after the last clear, ``done`` is pulsed for one cycle.

A flow whose peer is not ``open`` gets no grant and sends no answer or poll, and a grant
message at the head of either output FIFO whose peer is not open is dropped. A message
already offered on ``grant_out`` stays until it is taken, so that valid never falls
without ready.

*Not built in this release:* multicast flows.

Egress port scheduler (bvx_eps)
-------------------------------

The port scheduler has a context per possible first lane. Each context selects a class by
strict priority or WRR in packets (``bvx_eps_class_select``), skipping paused classes,
and prefetches up to five packets, counting the pops still in flight. One pop per cycle is
granted by the lane round robin described below, because with one-beat packets every beat
needs a pop.

A context walks its packet one host beat at a time. A beat covers two 64-byte chunks,
which with 192-byte cells may lie in two slots. The context keeps the coming slots of its
packet in a six-entry list in flops and a beat waits until the slots it reads are there.
A popped packet comes with its first two slots. The context reads the third slot from the
skip table of the output queues, when the packet starts if possible, and every later slot
from the third table, using the slot three places back. A fetched slot is registered
before it becomes an address and a table answers two cycles after the read, so each fetch
depends on a slot fetched three reads earlier, and a context can still fetch one slot per
cycle. A beat that would finish the slot that the next fetch reads waits until that read
is granted, which may be in the same cycle. A finished slot is freed and can be refilled
and relinked, so a fetch that lost arbitration for a few cycles would otherwise read the
link of another packet. With 128-byte cells every beat finishes a slot and needs a link
read, so the skip and third reads are each shared by the lane round robin too, and a port
gets link reads at the rate of its beats. A context hands a packet back only while none of
its pops is in flight.

The bank reads of a beat take three cycles and the beat enters a five-entry output FIFO.
Beats are shared among ports by an eight-way round robin over lanes
(``bvx_eps_lane_arbiter``), in which each lane requests for the port that owns it, so a
port gets a share in proportion to its lane count. The owner of each lane is held in flops
as a one-hot mask. A lane that is not a first lane is given to its own context while that
context or its queues hold a packet, so the queues of a former first lane drain after a
split change. The arbiter orders the contexts by the first lane that each owns from the
round-robin pointer on, using only flops, so a request reaches its grant through a few
gates. This matters because the third-read, beat and skip-read grants follow one another
in one cycle. Slots whose last chunk has been read are freed through two four-entry FIFOs.

``pause_in`` is registered once. A packet starts only while its class is not paused. A
prefetched packet of a paused class is handed back to the head of its queue, the newest
first so that the queue keeps its order. A started packet whose first beat has not yet
been offered is handed back last.

The ports in service (enabled first lanes) are registered once, like pause. A context
that is out of service still pops its queues, ignores pause and drops every packet that
starts, together with a started packet whose first beat has not been offered. A dropped
packet is walked beat by beat like a sent one and frees its slots through the same FIFOs,
so multicast read counts stay right, but its beats read no bank and take no room in the
output FIFO. A busy bit per lane, registered from the queue flags and the context, is
shown in ``EGR_LANE_BUSY``. The bit is set two cycles after a packet toward the lane is
enqueued, one cycle for the queue's packet count and one for the bit.

Registers (bvx_reg)
-------------------

The register block selects read data in the APB setup phase and completes every access in
the access phase. It holds the configuration registers in flops and drives the
``config_t`` structure that every unit reads. The port map is kept in two RAM copies,
written together, one read by host receive and one by APB, and both are cleared during
initialization because a RAM has no reset. The 227 event counters (51 global and 11 per link) are 32-bit flop
registers. Each unit reports its events as registered pulses, the register block
registers them once more and then counts, so a counter includes an event in reads whose
setup phase is two cycles after the pulse. ``HRX_PACKETS`` is the exception. Host receive
registers its pulse straight from the last beat, and the register block counts it without
the second register, so a packet is included in reads set up two cycles after its last
beat was taken. The pulse only enables the counter, whose increment is computed locally,
so the path from host receive is short. The drop counts of the same packet follow two
cycles later, because they wait for the port map and the checks.

The permit pool check multiplies the pool by the number of lossless classes and then by
the slots of one maximum packet (the credit scheduler's ``packet_slots``), one product per
stage, and compares the result with half the egress buffer. The enable bit of
``MC_PERMIT`` is delayed alongside, so ``mc_permit_enable`` in ``config_t`` is never set by
a pool that the check has not yet seen.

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

The interrupt status has one sticky bit per cause, 13 in all. ``ERR_FIRST`` records the
lowest cause of the first event after a clear, with the lowest link for a link cause and,
for a peer reset that ran out of time (cause 12), the adapter that the handshake unit
reports with its time-out event. The egress high-water mark follows
``total_slots`` of the egress status interface.

*Not built in this release:* the event counters are flops rather than a counter RAM, and there are no per-source credit event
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
logic is the reset gating of the handshake outputs (see Clock and reset) and the timer
hold of reorder, which is the admission stall or the local ``xoff`` of any link. The credit scheduler forms its write-off clock from the same two conditions.

The permit unit takes messages from the merge, sends them through the dispatcher and
takes the done reports of reassembly.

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
Token to service request                             1       Ready list in flops, request FIFO
Cell from the buffer manager to a link               2       Cell FIFO, numbering stage
Link transmit start to PCS beat                      3       Stage one, stage two, output queue
Lock loss to link removed from the sprayer           1       Registered usable mask
Admission to egress bank write                       1       Whole cell in one cycle
Reorder arrival                                      2       Bitmap read, classify and write
Release to reassembly                                6       Window and descriptor input
                                                             registers, slot and cell
                                                             registers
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
                               empty flags agree with the totals, no packet ends before it
                               starts, flow status never sent ahead of queued
``bvx_vca_table_checker``      Every forwarded value equals a shadow array of all writes
``bvx_dsp_checker``            Services only of listed queues, one cell per cycle to a ready,
                               reaching link without ``xoff``, sequence numbers count up per
                               destination and restart at a peer reset, cells of a packet
                               consecutive with the right index and packet number, no unicast
                               cell to a closed peer and no multicast cell to a group that
                               holds one, drops only of multicast or flushed cells,
                               ready-list flops within bounds, messages only to reaching links
``bvx_dsp_ready_checker``      Services in flight per unicast class and in all never above
                               the bound that the counts are sized for, the counts equal pops
                               less done reports, no done report with nothing in flight
``bvx_lnk_tx_checker``         Handshakes, no output queue overflow, one boundary decision per
                               cycle, no data cell started under plane ``xoff``, and none
                               offered later than 8 cycles after the ``xoff`` header
``bvx_lnk_rx_checker``         Handshakes, no receive-buffer overflow, known control outputs
``bvx_lnk_pack_checker``       An open cell holds one to seven messages, a closing cell finds
                               room
``bvx_msg_merge_checker``      Handshakes, each output carries only its own message type
``bvx_mcp_checker``            No done queue overflow, a done message for an unknown packet is
                               counted, output held until taken
``bvx_mcp_home_checker``       Free count never above the pool, only numbers below the pool go
                               out, a permit is never given while it is out, no give during
                               the reset wait or into a full FIFO
``bvx_mcp_source_checker``     A permit is never held twice, at most one unbound permit per
                               class, binds only with an unbound permit
``bvx_hlt_checker``            Usable links are up and enabled, lock loss removes a link in
                               the next cycle
``bvx_eoq_checker``            Every slot allocated and released exactly once, and released
                               only after as many reads as its fanout or by the walker,
                               occupancy equals the owned count, enqueued cell counts match
                               the bytes, pops answered after three cycles, a popped packet
                               of several cells has its successor link written before the
                               read, hand-backs never meet an enqueue or a pop of their
                               queue still in flight
``bvx_eoq_alloc_checker``      A slot is given only from a sub-bank not being read, a freed
                               slot is neither free nor ready
``bvx_eoq_links_checker``      The transmit side reads only skip and third entries written
                               for the cell now in the slot
``bvx_ero_checker``            Every slot leaves reorder exactly once, releases only inside
                               the window of a synchronized context, a burst releases at the
                               release point, input closed while a cell is held, a release
                               at least every 256 cycles in which a cell is held and the
                               engine has room, a summary bit
                               names a busy word, a peer restart is done only for the peer
                               last asked, also after a time-out withdrew the request, and
                               lets no packet of the peer out
``bvx_ecs_checker``            One outcome of each kind per cycle, one attempt in flight per
                               list, results return to the list that was tried, total
                               reservation within the buffer and never negative, an
                               arrival queue that must leave takes its bank and never
                               fills
``bvx_ecs_shaper_checker``     Port buckets owe at most one grant per class list, and the cell
                               shaper owes at most one estimate per list and stays within its
                               depth
``bvx_eps_checker``            Host handshake and byte-enable rules, sideband constant over a
                               packet, pops only of unpaused queues, hand-backs only of paused
                               ones, one beat, pop and read of each link table per cycle, each
                               granted only to a requesting context
``bvx_eps_port_checker``       A link read of a context addresses a slot it still holds, an
                               answer comes exactly when a pop of the context is due, and a
                               prefetched or started packet leaves only by its start, last
                               beat or hand-back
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
``bvx_ibm``  Cell buffer macros, read latency 4              512        256 x 256       32,768
``bvx_ibm``  Cell next pointers, engine and walker copies    2          16,384 x 14     448
``bvx_ibm``  Packet list                                     1          16,384 x 116    1,856
``bvx_ibm``  Tail table                                      1          4,104 x 74      297
``bvx_ibm``  Dequeue totals, read copy                       1          4,104 x 30      120
``bvx_ibm``  Head table                                      1          4,104 x 383     1,535
``bvx_ibm``  First packet per sublist                        3          4,104 x 116     1,395
``bvx_ibm``  Enqueued totals, read copy                      1          4,104 x 15      60
``bvx_vca``  Enqueued copies (queued totals, information)    6          4,104 x 59      1,419
``bvx_vca``  Sent copies (served totals and drain stamps)    6          4,104 x 64      1,539
``bvx_vca``  Dequeued and finished copies                    7          4,104 x 48      1,347
``bvx_vca``  Credit copies                                   6          4,104 x 48      1,154
``bvx_vca``  Granted copies                                  2          4,104 x 48      385
``bvx_vca``  Restart bases                                   1          4,104 x 72      289
``bvx_vca``  Flow-status reports and stamps                  2          4,104 x 24, 16  160
``bvx_dsp``  Ready-list links with budgets                   1          4,096 x 33      132
``bvx_lnk``  Transmit header and payload                     17 x 16    4 x 128         136
``bvx_lnk``  Receive header and payload                      17 x 16    64 x 128        2,176
``bvx_lnk``  Control packer message store                    16         16 x 128        32
``bvx_lnk``  Received message store                          16         16 x 135        34
``bvx_eoq``  Cell buffer macros, read latency 3              256        256 x 256       16,384
``bvx_eoq``  Cell links, skip and third links, walker links  4          8,192 x 13      416
``bvx_eoq``  Two cells before each cell                      1          8,192 x 27      216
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
``bvx_ero``  Per-source statistics, walker and read copies   2          128 x 256       64
``bvx_ecs``  Flow table banks                                4          2,048 x 374     2,992
``bvx_ecs``  Active-list next pointers                       1          8,192 x 7       56
``bvx_reg``  Port map copies                                 2          512 x 11        11
===========  ==============================================  =========  ==============  =======

The RAMs hold about 76,700 kbit, of which the two cell buffers take 49,152 kbit. Against
the memory budget of *Beaverton-XBAR architecture* (section Memory budget), the reorder
window takes both of its one-port banks, each 256 contexts by 1,024 entries of 13 bits
(a slot number needs no more), and there are 9,216 reassembly contexts as budgeted.

State that is read as a whole every cycle is kept in flops even where it is large. This
covers the token and pending bits of credit accounting (three vectors of about 4,100
bits), the 129 sequence counters of the sprayer, the reachability table, the reorder
context table with its summaries and skip counts, and the 179 counters.

Reduced configuration
---------------------

The reduced configuration is the same RTL with smaller counts, for layout and for proofs
at small sizes. You select it with the define ``BVX_REDUCED``, which
``rtl/bvx_top_reduced.f`` sets before it reads ``rtl/bvx_top.f``, so every unit and feature
is present at both sizes: the 1,024-bit host bus with eight lanes and eight classes,
multicast, permits, restart, the health monitor and the statistics. Only the constants at
the top of ``bvx_pkg`` change, and everything else derives from them.

==================  =========  =======  ===============================================
Constant            Full size  Reduced  Reason
==================  =========  =======  ===============================================
``NUM_LINKS``       16         4        Two links per plane, as at full size
``NUM_PLANES``      8          2        Enough for one plane lost under load
``NUM_ADAPTERS``    128        32       Two groups of 16 in the two-level pickers of
                                        restart, permits and the reorder skip walk
``NUM_FPORTS``      512        64       The 64 destination ports of the layout
                                        configuration
``NUM_MC_GROUPS``   4,096      256
``ING_SLOTS``       16,384     8,192    Keeps the reset XOFF level of 6,144 slots below
                                        the point where lossy packets stop, beside the
                                        fixed lossless reserve of 1,024 slots
``EGR_SLOTS``       8,192      2,048    Eight row sub-banks of one macro row each
``REORDER_WINDOW``  1,024      256      More than the 80 cells of 128 bytes that four
                                        links bring in the 200 cycles of plane skew of
                                        the reduced tests
==================  =========  =======  ===============================================

The reduced configuration has 64 destination ports, for example 32 adapters with two local
ports each or 16 adapters with four. It therefore has 520 ingress queues, 2,048 credit
scheduler flows, 64 reorder contexts, 2,304 reassembly contexts, 32 ingress and 8 egress row
sub-banks, and an initialization time of 8,208 cycles. Four links at 68.3 Gb/s carry
273 Gb/s raw, so the reduced configuration is not built for 400 Gb/s and its tests do not
measure throughput.

The cell header, the messages and the host sidebands keep their widths. Adapter, port and
group fields narrow to 5, 6 and 8 bits, the fields after them move toward the top of the
header and the messages, and the reserved field in front of the HEC (or at the end of a
message) takes the freed bits. The restart numbers stay in bits [15:0] of that field. In
the host sidebands the fields keep their order from bit 0 and the reserved bits at the top
grow. The worked cell example of the interface specification has the full-size widths.

Registers keep their addresses and field positions. Fields sized by the configuration
(adapter ID, link and plane enables, link status, the adapter of a port map entry,
thresholds in slots) have fewer bits, and the bits above read as zero and ignore writes, as
do ``ACTIVE_ADAPTERS1`` to ``3`` and the upper three multicast adapter words. Port map
entries, source weights and reorder source counters beyond the configured count read as
zero and ignore writes. Fields in ingress slots have 14 bits and fields in egress slots 12
bits in the reduced configuration, against 15 and 14 at full size. ``ING_XOFF``,
``ING_SHARED_XOFF`` and ``ING_LIMITS`` [14:0] are the exception, since they keep and read
back all 15 bits while only the low 14 take effect, and the pool slots of ``MCP_STATUS``
keep 14 bits at both sizes. The reset values of ``ING_XOFF`` (XOFF
at three quarters and XON at five eighths of the ingress slots), of the three credit
scheduler thresholds (a quarter, three quarters and fifteen sixteenths of the egress slots)
and of ``EOQ_MC_ADMIT`` (both levels at the egress slot count, 0x08000800 in the reduced
configuration) follow the slot counts, which gives the full-size values at full size.

The top-level testbench reads the sizes from the package it was built with and hands them
to the reference model through ``bvx_tb_sizes`` before the test starts, so the link count,
the field widths, the table sizes and the initialization time are never written twice. A
test that needs more adapters than the configuration has does not start, and so fails.

Synthesis
---------

``make synth`` maps the full-size design onto ASAP7 and times it at 533 MHz. Yosys
elaborates the whole design once with ``read_slang`` and writes it to ``bvx_top.il`` in
the build folder. Each unit is then read from that file as ``bvx_top`` instantiates it,
synthesized and timed in a run of its own, and the figures of the units are added up. The
flat design is too large for one run in the time and memory of a shared build machine.
Only link 0 is synthesized, so multiply the link figures by 16 for the device. The
top-level glue (the reorder timer hold) is not synthesized. The multicast pause source
(``bvx_mc_pause``) and the restart handshake unit (``bvx_rst``) are left out of the default
unit list and run when you name them (``SYN_UNITS="rst mc_pause"``).

The units run two at a time by default. You can set ``SYN_JOBS`` for more or fewer at a
time, ``SYN_UNITS`` for a subset (for example ``SYN_UNITS="dsp ecs" make synth``) and
``SYN_TIMEOUT`` for the time limit of one unit, 5,400 s by default. The script prints the
run time and peak memory of every unit. A unit that ends with status 137 was killed, most
often by the kernel for lack of memory, so run fewer units at a time. The larger units
(``bvx_ibm``, ``bvx_eoq``, ``bvx_ero``) take about 3 GB each.

Generic synthesis runs the coarse steps of the Yosys ``synth`` script, maps the memories
that stay in flops, and then does one fast optimization pass instead of the full loop,
which took most of the run on the larger units. Adders use the Kogge-Stone carry network
of the OpenROAD flow. ABC maps the logic with its delay-oriented mapper ``&nf``, then
buffers and sizes it against a ``BUFx2`` driver. It computes no structural choices
(``dch``), because that step did not finish on the larger units. Note that the slack
figures are therefore somewhat pessimistic against a full mapping.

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

In the pin-flop mode the macro version of ``bvx_ram_1p`` decodes the row and selects the
address in front of its pin flops. It keeps a copy of the enable flop per row and group of
16 columns, a copy of the write and address flops per group of 16 macros, and a copy of
the write data per group of 16 rows, so that no flop drives the pins of more than 16
macros. The copies carry the ``keep`` attribute, because Yosys would otherwise merge them
into one flop. The register-file version registers all its pins. Both are cycle for cycle
the same as the behavioral wrappers, apart from the read data of an idle macro.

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

The table gives the figures of a ``make synth`` run on this release. The target is 533 MHz
(1,876 ps) at the slow corner, which a unit meets with a worst slack of zero or more and
no failing endpoint. Area is in square microns and includes the macros. Slack is in
picoseconds. The link row is one link, so multiply it by 16 for the device.

=====================  =========  =========  ======  =======  ===========  =======
Unit                   Cells      Area       Macros  Flops    Worst slack  Failing
=====================  =========  =========  ======  =======  ===========  =======
``bvx_hrx``            80,906     10,615     0       12,367   170          0
``bvx_ibm``            1,761,562  2,240,482  1,560   275,464  52           0
``bvx_vca``            335,564    320,277    1,023   28,666   416          0
``bvx_dsp``            204,467    38,283     4       23,162   270          0
``bvx_lnk``, one link  96,828     21,160     34      16,516   201          0
``bvx_msg_merge``      20,016     2,084      0       1,025    946          0
``bvx_mcp``            40,130     5,097      0       5,554    919          0
``bvx_hlt``            27,645     4,001      0       5,172    838          0
``bvx_rst``            24,942     2,710      0       1,900    606          0
``bvx_mc_pause``       276        36         0       33       1,336        0
``bvx_ero``            1,487,725  1,479,645  462     136,635  -176         96,807
``bvx_eoq``            1,823,814  1,412,120  400     236,487  561          0
``bvx_ecs``            529,415    355,978    88      44,015   -207         20,013
``bvx_eps``            138,023    15,099     0       10,829   420          0
``bvx_reg``            264,841    104,669    36      31,023   239          0
=====================  =========  =========  ======  =======  ===========  =======

The row of ``bvx_dsp`` comes from a run of that unit on this release (``SYN_UNITS="dsp ero"``). The row of ``bvx_ero`` comes from a run of that unit alone on this release (``SYN_UNITS=ero``, 694 s and 4.8 GB for synthesis beside other runs), after its sixth timing attempt. The row of ``bvx_eps`` comes from a run of that unit alone on this release (``SYN_UNITS=eps``), with the pops and link reads shared by lane (95 s). Its worst path runs from the pointer of the third-read arbiter through the beat arbiter and the start of a packet into the fetch count of a port context. The rows of ``bvx_lnk`` and ``bvx_vca`` come from a run of those units (``SYN_UNITS="dsp eps lnk vca ecs"``, 865 s and 3.4 GB for the synthesis of ``bvx_vca``) after this release's changes to the output port scheduler, the link transmitter and credit accounting. The row of ``bvx_ecs`` comes from a run of that unit alone on this release (``SYN_UNITS=ecs``), with four flow table banks. The row of ``bvx_ibm`` comes from a run of that unit alone on this release (``SYN_UNITS=ibm``), with the wider count of flush events owed. The row of ``bvx_eoq`` comes from a run of that unit alone (``SYN_UNITS=eoq``, 1,072 s
and 5.2 GB for synthesis, 2,927 s in all) on its second timing attempt, described below. The other rows come from a run on the tree after the
dispatcher and credit scheduler fixes were merged. The ``bvx_mcp`` row comes
from a run of that unit alone (``SYN_UNITS=mcp``), which is not in the default unit list of
``syn/synth.sh``.

The row of ``bvx_reg`` comes from a run of that unit alone on this release
(``SYN_UNITS=reg``). The row of ``bvx_hrx`` comes from a
run of that unit alone on this release, with each cell linked three ahead. The worst path of ``bvx_dsp`` runs
from the held grant to the link arbiter of the grant lane, and that of ``bvx_reg`` from the
initialization count to the address pins of the group table macros.

The rows of ``bvx_rst`` and ``bvx_mc_pause`` come from a run of those two units alone, with
the time limit of the peer reset in ``bvx_rst``. The worst path of ``bvx_rst`` runs from the
held message through the link arbiter to its priority mask in 31 stages.

The ``bvx_ibm`` row is of its second timing attempt, described below.

Thirteen units meet 533 MHz. Two do not. ``bvx_eoq``, ``bvx_vca`` and ``bvx_ibm``, which met 533 MHz on their latest
attempts, are described after them:

* ``bvx_ecs`` misses by 207 ps at 20,013 endpoints on this release, whose flow table has four banks (268 ps at 20,868 endpoints with two banks and the charge by list, 233 ps at 18,494 endpoints before it, 210 ps at 17,656 endpoints after its third attempt). The worst path (51 stages) now runs from the flow of a bank's list append to the successor register of the held pick. Before it, the
  unit missed by 810 ps at 10,992 endpoints (363,724 cells), and 1,492 ps of that path were
  the last two cells, which drove the address pins of the flow table macros through the
  live-bit lookup and bank choice of the two-bank wrapper. The third attempt puts the flow
  table and the next-pointer RAM on the pin-flop mode, with the operation choice going
  straight into the pin flops in place of the operation register, so every macro pin of the
  unit is driven by its own flop copy and the grant rate is unchanged. A held pick takes the
  new head of its list from a successor register, the forwarding compares of both flow
  table stages are made a stage early, and stage two sizes both outcomes of a grant side by
  side. The worst path (54 stages) now runs from the held pick (``request_flow``) through
  the bank choice and operation choice of the scheduler and the live-bit lookup and
  write-bank choice of the flow table wrapper into its live bits. Registering the operation
  ahead of the wrapper would add a cycle to the attempt loop of a list, which then falls
  from 0.25 to 0.2 grants per cycle. A fix that keeps the rate is to look up the live bits
  of every candidate flow from registers in parallel, which has not been tried.
* ``bvx_ero`` missed by 5,221 ps at 116,380 endpoints in its first run. The worst path starts at the
  overrun context register and runs through 79 cell stages of window position arithmetic
  to the address pins of the reorder window macros. Its submodules were retimed in two
  attempts when timed alone (the release stage from -7,412 ps to -43 ps), but the paths
  between the submodules were not timed until this run. A second run of the same RTL gave
  -5,224 ps at 116,388 endpoints. More than half of that path is the last two cells,
  which drive the address pins of all 64 macros of a window bank (3,460 ps), because the
  flow does not buffer nets that end at macro pins. The next worst endpoints are the
  descriptor and arrival time tables (-2,826 ps), whose two-bank wrapper chooses the bank
  from the live bits and then steers every macro address of the bank. The first attempt
  against these registers the inputs of every window bank and of both slot tables, chooses
  the next release start a cycle ahead with its first sequence number, registers the
  overrun mark, and registers the window data and the released cell before they address
  the next table. The release to reassembly path grows from three to six cycles. A
  ``make synth`` run of this RTL gives 1,436,751 cells, 133,722 flops, a worst slack of
  -2,028 ps and 107,170 failing endpoints. The worst path then started at the
  initialization flag of reassembly and ran through the two-bank wrapper of the
  reassembly age table (33 stages) to its macro addresses. The second attempt puts the
  context table and the age copy of reassembly on the pin-flop mode of ``bvx_ram_1r1w``.
  The context read-modify-write and the timeout walker each take one cycle more, and the
  context pipeline forwards the writes of two cycles. The third attempt puts the window
  and slot table banks of ``bvx_ero_banks`` on the pin-flop mode of ``bvx_ram_1p`` in
  place of their own input register, whose single address flop drove all 64 macros of a
  window bank through the row decode. With the second and third attempts the unit misses
  by 1,254 ps at 104,468 endpoints. The worst path (70 stages) now starts at the read data
  of a copy of the released bitmap and runs through the release decision into the group
  choice of the release stage. The fourth attempt puts the reorder bitmap copies on the
  pin-flop mode of ``bvx_ram_1r1w``, so every bitmap macro pin is driven by a flop and the
  bank is chosen from a registered address a cycle ahead. This adds a cycle to the arrival
  pipeline, the head search and the release start (see Release and search). A ``make synth``
  run of this release gives 1,478,737 cells, 462 macros, 136,525 flops, a worst slack of
  -1,768 ps and 102,620 failing endpoints. Its worst path (78 stages) starts at the read
  data of the third copy of the released bitmap and runs through the release decision into the index of the second offer of a release group,
  which was found after the first. The fifth attempt keeps the release decision off every
  path that does not need it. The arrival stage classifies a cell for each release of its
  cycle and the decision only chooses among the outcomes, the early offer of an arrival is
  decided without it, and the word views of the release engine select their sources from
  flops in one AND-OR level. Each release group finds both offers side by side, the staged
  start takes the skip and bank of the pick, the next three timer values are kept in flops,
  and the skip count adds the skipped numbers a cycle later, so the skip report comes one
  cycle later. The release rate and the release rules are unchanged. With the fifth
  attempt the unit misses by 212 ps at 96,948 endpoints. The worst path (44 stages) starts
  at the register that marks a loaded read as belonging to the burst context and runs
  through the word views, the gap decision and the hand-off floor into the search floor of
  a context. Of the failing endpoints, 68,608 are live bits of the bitmap and slot table
  wrappers and 26,892 are flops of the context table, which the arrival outcome and the
  release write late in the cycle. The sixth attempt places an arriving cell against the
  head of its context, and computes the floor and the slide count, once for each of the
  three outcomes of the arrival stage, so the release decision only chooses among the
  results. A ``make synth`` run of this release gives 1,487,725 cells, 462 macros, 136,635
  flops, a worst slack of -176 ps and 96,807 failing endpoints. The worst path (41 stages)
  starts at the address of the last released-bank write that the arrival stage keeps for
  forwarding and ends at the search floor of a context.

* ``bvx_eoq`` missed by 1,488 ps at 1,704 endpoints (1,623,437 cells) in its first run. The
  worst path (41 stages) started at the copy flag of the local multicast replicator
  (``u_replicate.copying``) and ended at the address pins of the packet successor table
  (``u_queues.u_packet_next``), through the operation choice of the queue engine and the
  live-bit lookup and bank choice of its two-bank wrapper. The first attempt puts the
  descriptor and packet successor tables, the predecessor and first-cell tables of the cell
  links, the walker, read-count and kind tables of release, and the cell buffer macros on
  the pin-flop mode. The queue engine registers its operation and its pops before they
  address the tables, and each queue is split over four lists, so one queue can still be
  popped every cycle with a pop latency of three cycles. A run of that RTL alone meets
  533 MHz with a worst slack of 482 ps and no failing endpoint. Synthesis took 2,125 s and
  5.0 GB, and the run took 4,093 s with timing. Its worst path (28 stages) runs from the
  registered link source through the live-bit lookup of the cell successor table to its
  macro addresses, because that table and the skip table still had no pin flops.

  The second attempt puts those two tables on the pin-flop mode too, adds the third table,
  and lets the pop read the second slot of its packet (Egress output queues). It passes the
  unit test and the top-level tests, and a run of it alone meets 533 MHz with a worst slack
  of 561 ps and no failing endpoint (1,823,814 cells, 236,487 flops). Its worst path (35
  stages) runs from the registered write address of the queue engine to the live bits of the
  packet successor table, so it no longer ends at a macro pin. The
  skip and third reads of the port scheduler pass through its read-port arbiter before the
  live-bit lookup of their tables, so their bank choice does not start from a flop of
  ``bvx_eoq``. Because the synthesis flow does not buffer nets that end at macro pins, a
  slack of this unit means something only for the tables whose pins are all driven by flop
  copies.

``bvx_vca`` meets 533 MHz after four attempts, with a worst slack of 419 ps and no failing
endpoint. Before the first, it missed by 13,823 ps at 153,742 endpoints with 1,758 macros
and 196,404 flops. One stage of that path was an ``INVx1`` that drove the write data of 396
macro pins and took 12.7 ns, because ABC sizes and buffers only the nets it sees and a
macro pin is outside its view. The first attempt rebuilt the tables on register-file tiles
without live bits (-753 ps). The second reads the token bits of the s3 queues at s2, judges
aging at s2, decodes the row enables of every table copy ahead of their flops and copies
the address and data flops per group of 16 macros, so no pin has logic or more than 16
macros behind its flop (-347 ps). The third encodes the picks of both pending sets from
their one-hot grants and clears the picked bit from the grant itself (-193 ps). Its worst
path ran 37 stages from the group choice of the flow-status pending set through the word
select, the bit arbiter and the queue number to the read address flops of the table
copies, because synthesis built the word select (about 900 ps) and the grant encoder
(about 450 ps) as chains of ``OR5`` and ``AND5`` cells. The fourth attempt writes each bit
of the word select and of both encoders as a balanced OR tree in generate loops, because
``read_slang`` stops at 4,000 iterations of nested procedural loops. The worst path now
runs 30 stages from the s3 queue of a credit table copy through the forwarding compare and
the s3 decisions into the token bits.

``bvx_ibm`` missed by 5,307 ps at 53,664 endpoints before its first attempt. The worst path
(35 cell stages) started at the registered queue number of the append and ended at the
address pins of the macros of the two-bank enqueued-total copy in the service engine
(``u_enqueued``), through the live-bit lookup and bank choice of the two-bank wrapper. That
copy is 65 macros of 64 x 21 per bank, and one unbuffered net drove the address of all of
them. A first attempt that put the tail, head, first-packet and total tables on the pin-flop
mode of ``bvx_ram_1r1w``, with one more read stage in each, failed the unit test in its
flush case and fell to 750 cells per 1,000 cycles with many queues, so it was withdrawn
before synthesis.

The second attempt registers the pins of every macro of the unit, and the unit meets 533
MHz with 52 ps to spare on this release and no failing endpoint. Host receive links each cell three ahead
and the packet end carries the third slot, so both cell-link copies run on pin flops. The
packet list runs on pin flops with three sublists per queue. The queue tables read in two
cycles, and the engine keeps four waiting requests. The cell buffer macros register their
pins, which adds a cycle to the cell read and accounts for most of the 150,817 new flops.
The head table grows from 236 to 383 bits, the first-packet tables from two to three, and
the tail table and the packet list take the third sublist and slot, which together add 500
macros. The worst path (49 stages) now runs from the registered queue number
of the append through the tail-entry forwarding and the queue-limit decision to the live
bits of the packet list. With this attempt the buffer manager unit test passes (17 cases,
1,000, 999 and 992 cells per 1,000 cycles for one, many and two queues), and so do the host
receive unit test, 33 top-level tests with seed 1, among them ``tput_1500`` and
``tput_one_beat_single_voq`` with ``+steady``, and the five tests of the reduced
configuration. The whole of ``make test`` and the random-configuration seeds have not been
run on it.

Layout
------

``make pnr`` runs the stock OpenROAD flow on one unit of the reduced configuration, which
``PNR_UNIT`` names (``bvx_hlt`` by default). The reduced top is too large for one run on a
shared build machine, so units are laid out one at a time from the same configuration file
and constraints. ``syn/pnr.sh`` elaborates the reduced top with the macro wrappers of
``syn/rtl``, keeps the unit as the top instantiates it, flattens it into one module, and
runs the flow with ``syn/config.mk`` and ``syn/constraints.sdc``. The results go to
``build/pnr/<unit>`` (or below your ``BUILD``), and ``syn/pnr_report.py`` then prints the
figures. You need ``FLOW_HOME`` to point at the flow. The flow runs on two threads
(``NUM_CORES``), which you can raise on a machine of your own.

Setup is checked at the slow corner (WC) and hold at the fast corner (BC), and the flow
repairs both checks at both corners. The macros of the wrappers are in ``ADDITIONAL_LEFS``
and ``ADDITIONAL_LIBS`` even where a unit has none. Every unit reads the whole
configuration structure as a port of about 1,500 bits, so pins are placed one track apart
and the core utilization is 30%, or a small unit would not have the perimeter for its
pins.

Port constraints
~~~~~~~~~~~~~~~~

The constraints give a 1,876 ps clock on ``clk`` and a minimum and a maximum delay on every
other port, reset included, because the flow buffers reset. Every port of a unit faces a
flop of a neighboring unit. In the assembled device that flop hangs off the same clock tree,
so its clock arrives an insertion delay after the edge at the clock root. A unit laid out
alone has only its own tree, and its flops see the clock late by their own insertion delay.
The port delays therefore start from the neighbor's insertion delay, taken between
``insertion_min`` (30 ps) and ``insertion_max`` (250 ps).

===============  ===========  ================================================================
Delay            Value (ps)   Reason
===============  ===========  ================================================================
Input, maximum   625.2        The latest neighbor clock (250 ps) and a fifth of the cycle for
                              logic and wire outside the unit
Input, minimum   60           The earliest neighbor clock (30 ps) and the fastest
                              clock-to-output delay of ``DFFHQNx1`` at BC (32 ps, taken
                              as 30 ps)
Output, maximum  335.2        A fifth of the cycle outside the unit, less the earliest
                              neighbor clock, because the capturing flop is clocked that
                              much later
Output, minimum  -60          Data must not change at the port before 60 ps, the earliest
                              arrival that the receiving unit assumes on its inputs
===============  ===========  ================================================================

The minimum delays split the hold check of a boundary between its two units. The
receiving unit checks its own flops against its own clock tree with input data that can
change 60 ps after the edge, and the driving unit guarantees that its outputs do not
change before then. Because one value serves both corners, the minimum input delay is
pessimistic at WC, where the receiving flops are clocked about twice as late as at BC, and
the flow adds hold buffers on input paths for WC.

The insertion delays come from the units laid out. The earliest flop clock at BC is 33 ps
in ``bvx_mc_pause``, whose clock tree has two buffer levels, and the latest at WC is
175 ps in ``bvx_msg_merge``. ``insertion_min`` is set below the earliest, and
``insertion_max`` leaves room for the deeper trees of the larger units. The report script
fails a layout whose earliest flop clock at BC is below ``insertion_min`` or whose latest
flop clock at WC is above ``insertion_max``, so every unit laid out launches its outputs
no earlier and no later than its neighbors assume.

Note that the maximum delays keep a fifth of the cycle outside the unit on each side, so
the two budgets of a boundary add up to more than a cycle. A path that crosses a boundary
is therefore met only if one side of it is a flop close to the port, and no check confirms
this for every port.

Results
~~~~~~~

The report script reads the worst slack of setup and hold at both corners and the arrival
of the rising clock edge at the flops at both corners (written by
``syn/pnr_corners.tcl`` after the final report), the standard-cell count and area, the
utilization, the macro count and the total power of the final design, and the violation
count of the detailed router. It fails when a report or a figure is missing, when a slack
is negative, when a flop clock lies outside the insertion delays of the constraints, when
the router left a violation or when the flow stopped early. The flow
stops on its own if a net is left unrouted.

The table gives what the runs of this release reached, each with the committed
configuration file and constraints. Slack and clock arrival are in picoseconds, area in
square microns and power in milliwatts. Every unit in it was routed through the final
report.

=================  ======  =====  =====  ==========  ===========  ======  ===  =====
Unit               Cells   Setup  Hold   Area (um2)  Utilization  Macros  DRC  Power
                           WC     BC
=================  ======  =====  =====  ==========  ===========  ======  ===  =====
``bvx_hlt``        4,458   585.2  0.00   546         34.6%        0       0    1.0
``bvx_msg_merge``  12,160  268.6  24.2   1,460       35.5%        0       0    4.5
``bvx_rst``        6,318   269.3  26.3   690         32.0%        0       0    1.7
``bvx_mc_pause``   439     794.4  32.2   39          6.6%         0       0    0.07
=================  ======  =====  =====  ==========  ===========  ======  ===  =====

The clock reaches the flops at these times after the clock root.

=================  ===========  ===========
Unit               BC           WC
=================  ===========  ===========
``bvx_hlt``        64 to 75     126 to 146
``bvx_msg_merge``  82 to 101    145 to 175
``bvx_rst``        60 to 74     109 to 130
``bvx_mc_pause``   33 to 36     64 to 68
=================  ===========  ===========

On two threads beside other builds the runs took 1,006 s (``bvx_hlt``), 2,427 s
(``bvx_msg_merge``), 1,094 s (``bvx_rst``) and 171 s (``bvx_mc_pause``). ``bvx_mc_pause``
has about four pins for every cell, so ``syn/config.mk`` gives it a core utilization of
5%, which leaves a die edge long enough for its pins. ``bvx_mcp`` and the larger units
have not been laid out.

Cell counts at reduced size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth CONFIG=reduced`` synthesizes the units of the reduced configuration with the
flow of the Synthesis section. The table gives the units synthesized at reduced size. All
of them meet 533 MHz at the slow corner before placement except ``bvx_ecs``, which misses
by 232 ps at 5,396 endpoints. Its worst path (48 stages) starts at the registered read row
of a flow table bank, which steers the read data of every macro row, and runs through the
stage-one forwarding and report update into the stage-two registers. ``bvx_vca`` missed by
641 ps at 2,686 endpoints in the previous release and now meets 533 MHz with 445 ps to
spare. Neither unit was synthesized at reduced size on the RTL just before these changes. The other units (``bvx_ibm``, ``bvx_dsp``,
``bvx_lnk``, ``bvx_eoq``, ``bvx_ero`` and ``bvx_eps``) were not synthesized at
reduced size in this release, because the build machine's one synthesis slot was held by
full-size runs, so there is no cell count of the reduced top. ``bvx_ecs``, ``bvx_reg``,
``bvx_vca`` and ``bvx_hrx`` alone are past 40,000 cells each, so the reduced top is laid out unit by unit.
The last five rows come from the previous release, which kept only their cell counts.

=================  =======  ==========  ======  ======  ===========
Unit               Cells    Area (um2)  Macros  Flops   Worst slack
=================  =======  ==========  ======  ======  ===========
``bvx_reg``        104,699  15,762      10      12,169  788
``bvx_vca``        77,690   51,099      150     9,023   445
``bvx_ecs``        259,959  102,269     194     19,660  -232
``bvx_hrx``        69,979   9,485       0       11,985  174
``bvx_mcp``        26,318
``bvx_msg_merge``  9,761
``bvx_rst``        5,889
``bvx_hlt``        3,796
``bvx_mc_pause``   276
=================  =======  ==========  ======  ======  ===========
