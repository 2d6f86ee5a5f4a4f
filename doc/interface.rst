Beaverton-XBAR interface specification
======================================

Beaverton-XBAR connects the packet processor of a line card to a cell fabric of eight
independent planes. Host packets arrive on a 1,024-bit AXI4-Stream port, are carved into
cells, wait in virtual output queues until the destination adapter grants credit, and
leave over up to sixteen 128-bit fabric links. Cells from the fabric are reordered per
source, reassembled and sent to the host on a second AXI4-Stream port. This document
gives everything that is visible at the ports and registers. The credit protocol between
adapters is described in the companion document *Beaverton-XBAR credit protocol*.
Everything here is given for the full-size build. The reduced layout configuration has
four links, fewer adapters, ports, groups and slots, and narrower fields, as *Beaverton-XBAR
design* (section Reduced configuration) lists.

Clock, reset and initialization
-------------------------------

The block has one clock, ``clk``, at 533 MHz, and one synchronous active-low reset,
``rst_n``. Every port is synchronous to ``clk``. There is a single clock domain, so a
reset always resets the whole block.

While ``rst_n`` is low and for exactly 16,400 cycles after it goes high (the
initialization time), the block fills its free lists and no port accepts a transfer.
Count the first rising edge at which ``rst_n`` is sampled high as cycle 0. From cycle
16,400 on, every port operates normally. During reset and initialization the ports
behave as follows.

.. list-table::
   :header-rows: 1

   * - Port
     - Behavior during reset and initialization
   * - Host receive
     - ``hrx_tready`` is low.
   * - Host transmit
     - ``htx_tvalid`` is low.
   * - Pause out
     - All bits are low.
   * - Link transmit
     - ``link_tx_valid`` is low.
   * - Link receive
     - Beats are discarded and not counted.
   * - APB
     - Every access completes in its access phase with ``pslverr`` high, ``prdata`` zero
       and no effect.
   * - Interrupt
     - ``irq`` is low.

Every register returns to its reset value, every counter to zero, and all traffic held
in the block is lost. A reset of the device alone keeps no state at all, restart
handshake records included. Its peers keep what they hold for it until they see a restart
message with a new number, so you must write a restart number other than the one used
before the reset, as given under Restart handshake, before you enable the handshake.

The restart handshake is off after reset. In the first cycle after initialization, and
for as long as ``RESTART_CONFIG`` [0] stays clear, every peer counts as open to the
dispatcher and the credit scheduler, header bits [31:16] are sent as zero and never
checked, restart messages are neither sent nor taken, and an APB access completes like
any other.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``hrx_tvalid``
     - in
     - 1
     - Host receive beat valid
   * - ``hrx_tready``
     - out
     - 1
     - Host receive beat accepted
   * - ``hrx_tdata``
     - in
     - 1,024
     - Packet data, byte i in bits [8i+7:8i]
   * - ``hrx_tkeep``
     - in
     - 128
     - Byte valid
   * - ``hrx_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``hrx_tid``
     - in
     - 3
     - First lane of the source port
   * - ``hrx_tuser``
     - in
     - 32
     - Receive sideband, see below
   * - ``htx_tvalid``
     - out
     - 1
     - Host transmit beat valid
   * - ``htx_tready``
     - in
     - 1
     - Host transmit beat accepted
   * - ``htx_tdata``
     - out
     - 1,024
     - Packet data
   * - ``htx_tkeep``
     - out
     - 128
     - Byte valid
   * - ``htx_tlast``
     - out
     - 1
     - Last beat of a packet
   * - ``htx_tdest``
     - out
     - 3
     - First lane of the local destination port
   * - ``htx_tuser``
     - out
     - 16
     - Transmit sideband, see below
   * - ``pause_out``
     - out
     - 64
     - Pause request to the packet processor, bit lane x 8 + class
   * - ``pause_in``
     - in
     - 64
     - Pause from the packet processor, bit lane x 8 + class
   * - ``link_tx_data``
     - out
     - 16 x 128
     - Link transmit beat, link l in bits [128l+127:128l]
   * - ``link_tx_valid``
     - out
     - 16
     - Link transmit beat valid
   * - ``link_tx_ready``
     - in
     - 16
     - PCS takes the beat
   * - ``link_rx_data``
     - in
     - 16 x 128
     - Link receive beat
   * - ``link_rx_valid``
     - in
     - 16
     - Link receive beat valid, always taken
   * - ``link_block_lock``
     - in
     - 16
     - PCS block lock
   * - ``paddr``
     - in
     - 16
     - APB byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write strobes, must be all ones
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pready``
     - out
     - 1
     - Always high, every access completes in its access phase
   * - ``pslverr``
     - out
     - 1
     - Access refused, see the register section
   * - ``irq``
     - out
     - 1
     - Level interrupt

Host ports and lanes
--------------------

The host side is built from eight 50G lanes. A local port is an aligned group of 1, 2,
4 or 8 lanes and is named by its first lane. The grouping is set by the ``BREAKOUT``
register as a tree of seven split bits.

.. list-table::
   :header-rows: 1

   * - Bit
     - When set
   * - 0
     - Lanes 0-7 form two groups, 0-3 and 4-7. When clear, lanes 0-7 are one port.
   * - 1
     - Lanes 0-3 form two groups, 0-1 and 2-3 (only when bit 0 is set).
   * - 2
     - Lanes 4-7 form two groups, 4-5 and 6-7 (only when bit 0 is set).
   * - 3 to 6
     - Lane pair 2(b-3), 2(b-3)+1 forms two single-lane ports (only when the bit above
       it, 1 for pairs 0 and 1 and 2 for pairs 2 and 3, is set).

For example ``BREAKOUT`` = 0x00 is 1x400G, 0x01 is 2x200G, 0x07 is 4x100G, 0x7f is
8x50G, and 0x05 gives one 200G port (lane 0), one 100G port (lane 4) and one 100G port
(lane 6). A port carries traffic only while its first lane is set in ``LANE_ENABLE``.

Host receive
~~~~~~~~~~~~

Each beat belongs to the port named by ``hrx_tid``, which must be the first lane of an
enabled port. Beats of different ports may interleave at any beat boundary. The beats
of one port form its packets in order. Every beat but the last of a packet has
``hrx_tkeep`` all ones, and the last beat has a contiguous run of ones from bit 0.

The sideband is taken from the first beat of a packet, except the error flag, which is
taken from the last beat.

.. list-table::
   :header-rows: 1

   * - ``hrx_tuser`` bits
     - Field
     - Meaning
   * - [8:0]
     - dst_port
     - Global fabric port, 0 to 511, looked up in the port map (ignored for multicast)
   * - [11:9]
     - class
     - Traffic class, below ``NUM_CLASSES``
   * - [12]
     - multicast
     - Multicast packet, sent to the group in mc_group
   * - [24:13]
     - mc_group
     - Multicast group
   * - [25]
     - error
     - On the last beat, the packet is bad and is dropped
   * - [31:26]
     - reserved
     - Zero

A packet is accepted for transport when its length is 64 to 9,216 bytes and no more
than ``MAX_PACKET``, its port-map entry is valid (unicast) or its group has a non-empty
adapter set (multicast), its class is below ``NUM_CLASSES``,
its ``hrx_tkeep`` follows the rule above and its error flag is clear. Any other packet is
dropped whole and counted by reason, and a packet that finds no free cell slot is
dropped and counted as a buffer drop. A packet with several faults is counted once,
under the first of length, port, class, group, error and buffer. Packets offered right
after initialization see the reset values, so with ``LANE_ENABLE`` still zero they are
taken, counted in ``HRX_PACKETS`` and dropped as port faults. ``hrx_tready`` is low only during reset and
initialization and while the buffer manager cannot take the beat. A new packet can
start in every cycle.

The ingress buffer has 16,384 slots in 64 sub-banks of 256 (slot bits [13:8] name the
sub-bank). A cell gets its slot in the cycle of the beat that completes it, and a beat
completes two cells only with 192-byte cells, when the last beat of a packet also carries
a tail of at most 64 bytes. A beat finds slots when free slots exist in as many sub-banks
as it completes cells, not counting the sub-bank that the buffer reads in the next cycle.
A slot can be given out again from the second cycle after its cell has been read. The
slots of a dropped packet are walked back one per cycle, after those of packets dropped
before it, and each can be given out again from the second cycle after its turn. The
buffer manager cannot take a beat while ten or more dropped packets that hold slots wait
for their walk to start, and this is the only cause of a low ``hrx_tready`` after
initialization. At most six more packet ends reach the queue after ``hrx_tready`` falls, so
it rises again at the latest once the slots of seven dropped packets have been walked. A
beat that finds too few slots takes none, and its packet is taken to the end and dropped as a
buffer drop. While three or more sub-banks hold free slots, no packet is dropped for lack
of a slot.

Ingress admission
~~~~~~~~~~~~~~~~~

Admission decides on a packet at its first beat, so a refused packet takes no slot and an
admitted packet finds a slot for every cell. The length is not known at that point, so the
rules keep room for a maximum packet of *C* cells, which is ``MAX_PACKET`` (at most 9,216
bytes) divided by the cell size and rounded up. A refused packet is still taken from the
host bus to its end and is counted when it ends, under its host fault if it has one.

Admission counts the slots of each class and of each source lane and class from the cycle
a cell takes its slot until the cell is read out or, for a dropped packet, until the walk
frees that slot, and the slot is not free in that time. A packet dropped at its end
therefore keeps counting against the buffer rule for about a cycle per cell, and longer
while earlier dropped packets are still being walked. Let *F* be the number of free
slots, *R* the lossless reserve of ``ING_RESERVE``, *M* the guaranteed limit and *e* the
extra shift of the class (both from ``ING_LIMITS``). The rules are checked in this order.

.. list-table::
   :header-rows: 1

   * - Packet
     - Refused at its first beat when
     - Counted in
   * - Lossy
     - *F* less *R*, less 24, less *C* for every lossy packet in progress one cycle
       earlier, is below 2 x *C*
     - ``HRX_DROP_BUFFER``
   * - Lossy, ``ING_LIMITS`` [15] set
     - its class holds more than max(*M*, *F* >> (class shift + *e*)) - *C* - 4 slots
     - ``IBM_DROP_CLASS``
   * - Lossless
     - its source lane and class holds more than XOFF + ``ING_HEADROOM`` - *C* - 4 slots
     - ``IBM_DROP_HEADROOM``, ``IRQ_STATUS`` [2]

The first rule holds whatever ``ING_LIMITS`` says, so lossy packets never take the last
*R* free slots, which stay for lossless traffic. The counts reach the rules up to three
cycles late and *F* up to two cycles late. The margins of 4 and 24 slots cover the cells
taken and released in that time.

The queue limit acts at the packet end, because the occupancy of a queue is only known
when the packet joins it. A lossy packet is refused there when ``ING_LIMITS`` [15] is set
and its queue would hold more than max(*M*, *F* >> (VOQ shift + *e*)) slots with it,
counted from append to read-out, and is counted as ``IBM_DROP_VOQ``. Such a packet holds
its slots until it ends, and a refused packet never reaches credit accounting.

Lossless classes are protected by pause. Bit ``8 x lane + class`` of ``pause_out`` is
high while either of two states holds for a lossless class:

* Its own state rises in the cycle after the last beat of a packet that takes the slots
  held by that source lane and class above the XOFF level of ``ING_XOFF``, and falls in
  the cycle after they are at or below the XON level. A packet is held from its last beat
  until each of its cells is read out. A packet that is dropped after its last beat (by a
  host check, for want of a slot or by the unreachable flush) is still counted until the
  fifth cycle after that beat, so it can raise the pause, which then holds until XON.
* The shared state rises for every lossless class below ``NUM_CLASSES`` of every enabled
  port in the third cycle after the host beat whose cell takes *F* below the shared XOFF
  level of ``ING_SHARED_XOFF``, and falls in the third cycle after the cell read or freed
  slot of a dropped packet that brings *F* back to the shared XON level or above.

The packet processor must stop starting packets of a paused class within 256 cycles of
the rise of ``pause_out``, and may finish the packets it has started. The own state
covers one source. Two packets of 72 slots each can still be outside its count when it
rises, and the headroom rule keeps room for one more maximum packet, so the headroom must
be at least 256 + 3 x 72 + 4 = 476 slots. The reset value of 1,024 slots covers it.
The shared state covers the whole buffer. After it rises, every port can still send for
256 cycles and finish a packet per lane, at most 256 + 8 x 72 = 832 slots at one beat a
cycle, and these must come from the reserve, because lossy packets stop at *R*. The reset
values (*R* = 1,024, shared XOFF 1,088 and shared XON 2,112 free slots) keep a lossless
packet whose source obeys pause from ever meeting a full buffer. Keep *R* at 832 or more
and the shared XOFF level above *R*. The reset XOFF level lies below the point where lossy
packets stop (*R* + 24 + 2 x *C*, at least *R* + 96), so a lossy flood is refused before
it pauses lossless traffic that shares its host port.

Host transmit
~~~~~~~~~~~~~

Packets leave on ``htx_*`` with the same beat rules. ``htx_tdest`` names the first lane
of the local port, and ports interleave beat by beat in proportion to their lane count.
``htx_tvalid`` and the beat are held until ``htx_tready``. The sideband is constant
over a packet.

.. list-table::
   :header-rows: 1

   * - ``htx_tuser`` bits
     - Field
     - Meaning
   * - [2:0]
     - class
     - Traffic class
   * - [9:3]
     - src_adapter
     - Adapter that received the packet from its host
   * - [10]
     - multicast
     - Multicast packet
   * - [15:11]
     - reserved
     - Zero

Packets of one source adapter, local port and class leave in the order in which that
adapter received them. No other order is promised.

A port whose first lane is clear in ``LANE_ENABLE`` starts no packet. A packet toward
it, or toward a lane that is not the first lane of a port under ``BREAKOUT``, is dropped
when it comes to start, whatever the pause of its class. Its slots are freed, and it is
counted in ``EPS_DROPS``, once for every copy of a multicast packet. A packet whose first
beat has been offered is sent whole, and a packet can still start up to 9 cycles after the
access phase of the write that clears the first lane, not counting cycles in which
``htx_tvalid`` is high and ``htx_tready`` low. Packets that start from the second cycle
after the access phase of the write that sets the first lane again are sent.
Class order at host transmit (``EPS_STRICT`` and ``EPS_CLASS_WEIGHT``) applies to packets
still in the output queues. Each port takes up to five packets from its queues ahead of the
packet it is sending, and host transmit holds up to five beats in its output FIFO, the
beat on the bus included. A packet of a higher strict class that arrives later cannot
overtake these, so up to eleven one-beat packets can leave ahead of it.

Pause
~~~~~

Bit ``8 x lane + class`` of ``pause_in`` stops the port whose first lane is ``lane``
from starting packets of that class. A packet already started finishes, and a packet
can still start up to 8 cycles after the bit rises, not counting cycles in which
``htx_tvalid`` is high and ``htx_tready`` low. A beat already offered on the bus is never
withdrawn, so a first beat held by backpressure still leaves. Bit
``8 x lane + class`` of ``pause_out`` asks the packet processor to stop sending that
class on the port whose first lane is ``lane``. It is driven for lossless classes only,
as given under ingress admission.

Fabric links
------------

Link ``l`` connects to plane ``l / 2``, so every plane has two links. Each link is a
128-bit ready/valid interface to a PCS. On transmit, a beat moves when ``link_tx_valid``
and ``link_tx_ready`` are both high, and the beat is held while ``link_tx_ready`` is low.
On receive, every beat with ``link_rx_valid`` high is taken, since the PCS has no ready.
``link_block_lock`` low takes the link out of service.

Cells
~~~~~

Byte i of a beat is bits [8i+7:8i], and bytes go on the link in increasing order. A
cell is one header beat, zero to 16 payload beats and one trailer beat. Beats of one
cell need not be back to back. The header gives the number of payload beats: a data
cell carries ``ceil(length / 16)`` payload beats, and bytes past ``length`` in the last
payload beat are zero on transmit and ignored on receive.

.. list-table:: Header beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [127:124]
     - type
     - 0 idle, 1 unicast data, 2 multicast data, 3 control, 4 reachability, 5 multicast
       control, others unknown
   * - [123]
     - xoff
     - The sender's receive buffer on this link asks the far end to stop data cells
   * - [122:116]
     - src_adapter
     - Sending adapter, or the plane number in a reachability cell
   * - [115:109]
     - dst_adapter
     - Receiving adapter (unicast and control cells)
   * - [108:100]
     - dst_port
     - Global fabric port of a unicast cell
   * - [99:97]
     - dst_lane
     - Local first lane of that port at the destination
   * - [96:94]
     - class
     - Traffic class
   * - [93:82]
     - mc_group
     - Multicast group of a multicast cell
   * - [81:66]
     - seq
     - Cell sequence number, one counter per source and destination adapter for unicast
       and one per source for multicast, wrapping at 2^16. The counters start at zero after
       reset, and the unicast counter toward a peer starts at zero again at its peer reset.
   * - [65:50]
     - packet_seq
     - Sequence number of the first cell of the packet
   * - [49:43]
     - cell_index
     - Position of the cell in its packet, from 0
   * - [42]
     - first
     - First cell of a packet
   * - [41]
     - last
     - Last cell of a packet
   * - [40:32]
     - length
     - Payload bytes: 1 to the cell size for data, 16 per message for control, 16 for
       reachability, 0 for idle
   * - [31:24]
     - src_number
     - Restart number of the sending adapter (data and control cells, handshake enabled)
   * - [23:16]
     - dst_number
     - Restart number of ``dst_adapter`` as the sender holds it (unicast and control cells,
       handshake enabled), zero in multicast cells
   * - [15:0]
     - hec
     - Header check sequence

The HEC is the CRC-16 with polynomial 0x1021 and initial value 0xFFFF, without
reflection or final inversion, over header bytes 2 to 15 in increasing order, each byte
taken most significant bit first. The receiver finds cell boundaries by the HEC. After a
header whose HEC fails, it hunts beat by beat for the next beat whose HEC is good, and
discards what it passes over.

The trailer beat holds the CRC-32 of the cell in bits [31:0], with zero above. The CRC is
zlib's ``crc32`` (reflected polynomial 0xEDB88320, initial value and final inversion all
ones) over all 16 bytes of the header beat and of every payload beat, in link order. Bit 0
of the CRC value is bit 0 of the trailer beat.

A data cell carries up to the configured cell size. Cells of a packet carry the packet's
bytes in order, and every cell but the last is full. The last carries the remaining
bytes. A 300-byte packet with 128-byte cells is therefore carried as cells of 128, 128
and 44 bytes, the last with three payload beats.

Worked example
~~~~~~~~~~~~~~

A unicast cell from adapter 3 to adapter 9, global port 37, lane 2, class 5, sequence
number 0x1234 as both ``seq`` and ``packet_seq``, first and last, with 64 payload bytes
0x00, 0x01, ... 0x3f, has the header beat 0x10312255400048d048d0064000009dc1. Its bytes
on the link, from byte 0, are c1 9d 00 00 40 06 d0 48 d0 48 00 40 55 22 31 10, so the HEC
is 0x9dc1. Four payload beats follow, the first carrying bytes 0x00 to 0x0f with 0x00 in
bits [7:0]. The trailer beat is 0x35a28054 in bits [31:0]: that is ``zlib.crc32`` of the
80 bytes of header and payload.

Control cells
~~~~~~~~~~~~~

A control cell carries one to eight messages for one destination adapter, one message
per payload beat. The link packs a message into the open control cell when it is for the
same destination, the cell holds fewer than eight messages and the message comes within
the packing wait of ``LNK_CONFIG`` (at least one cycle) after the cell's first message.
A message for another destination closes the open cell. The header has type 3, ``src_adapter``, ``dst_adapter`` and ``length``
= 16 x messages, and all other fields zero except ``xoff`` and ``hec``.

.. list-table:: Message beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [127:124]
     - type
     - 1 grant, 2 flow status, 3 multicast pause, 4 restart, 5 to 8 permit messages, 0 and
       others ignored
   * - [123:115]
     - port
     - Global fabric port of the flow
   * - [114:112]
     - class
     - Class of the flow
   * - [111:88]
     - total0
     - Grant: bytes granted. Flow status: bytes queued.
   * - [87:64]
     - total1
     - Grant: queued cells that the destination had seen (the echo). Flow status:
       cells queued.
   * - [63:40]
     - total2
     - Flow status: bytes sent
   * - [39:16]
     - total3
     - Flow status: bytes aged or clamped
   * - [15:0]
     - reserved
     - Flow status: bits [2:0] give the destination lane of the port. Zero otherwise.

Every total is a running count modulo 2^24 since the flow's last restart. A total
counts only when it is ahead of the stored one by less than half the range, so a
duplicated, stale or reordered message has no effect. The meaning of each total and the
rules for sending messages are given in the credit protocol document.

A restart message (type 4) uses the upper bits of ``total0`` and leaves every other field
zero. Its rules are given under Restart handshake.

.. list-table:: Restart message
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [127:124]
     - type
     - 4
   * - [111:104]
     - number
     - Restart number of the sending adapter
   * - [103:96]
     - held_number
     - Restart number of the receiving adapter as the sender has recorded it, zero when
       none is recorded
   * - [95]
     - held_valid
     - The sender has recorded a number for the receiver
   * - [94]
     - answer
     - The message answers a restart message and is not answered itself

A permit message (types 5 to 8) carries a class, in ``MC_DONE`` a packet number, and in
``GIVE`` and ``FREE`` a permit number and generation. Its rules are given in the credit protocol document (Lossless multicast permits). While
``MC_PERMIT`` is disabled a received permit message is discarded and counted in
``MSG_DROPPED``.

.. list-table:: Permit message
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [127:124]
     - type
     - 5 ``ASK``, 6 ``GIVE``, 7 ``MC_DONE``, 8 ``FREE``
   * - [123:121]
     - class
     - Lossless class of the permit
   * - [120:105]
     - packet_seq
     - ``MC_DONE``: sequence number of the first cell of the packet. Zero otherwise
   * - [104:101]
     - permit
     - ``GIVE`` and ``FREE``: number of the permit at the home. Zero otherwise
   * - [100:97]
     - generation
     - ``GIVE`` and ``FREE``: generation of the permit. Zero otherwise
   * - [96:0]
     - reserved
     - Zero

Multicast backpressure
~~~~~~~~~~~~~~~~~~~~~~

An egress that is congested with multicast of a lossless class tells every adapter to
stop sending multicast of that class. It sends a multicast control cell (type 5) on every
link in service, with ``src_adapter``, ``mc_group`` = 4095, ``length`` = 16, all other
fields zero except ``xoff`` and ``hec``, and one message beat. The planes replicate a
type 5 cell to every adapter, so group 4095 is reserved for this use and must hold every
adapter in the planes' group tables.

The message has type 3 (multicast pause) and carries the congested classes in bits
[95:88] (the low eight bits of ``total0``), bit c for class c. Every other field is zero.
Only classes set in ``LOSSLESS`` are reported. A pause is sent at once when a class
becomes congested and then every ``MC_PAUSE`` refresh interval while any class stays
congested. Nothing is sent when congestion ends. A pause cell goes ahead of every other
cell and takes three beats, so keep the refresh interval in the hundreds of cycles (a
refresh of 0 sends one every cycle and starves the link).

A receiver takes the multicast pause messages of any control cell, of either type, that
passes the acceptance rules. It stops multicast of each named class for ``MC_PAUSE``
expiry cycles after the last message that named the class, counted from every adapter
together. A class therefore restarts one expiry time after the last congested adapter
stops refreshing. Set the expiry above the refresh interval plus the largest plane skew,
several refresh intervals if a lost message must not restart a class. An expiry of 0
ignores multicast pause.

The egress queues report a class as congested while its multicast slots are above the
congestion threshold of ``EOQ_MC_ADMIT``, and the dispatcher stops starting multicast
packets of a stopped class. From the stop in the table below no packet of that class
starts, and a packet already started is sent whole.

.. list-table:: Multicast pause reaction, with ``link_tx_ready`` high
   :header-rows: 1

   * - Step
     - Cycles
   * - Congestion to the pause cell's header on every link in service, behind at most one
       cell of 256 bytes
     - 22
   * - Plane latency, from header out to header in
     - set by the plane
   * - Header in to the stop of the class toward the dispatcher
     - 5
   * - Total
     - 27 plus the plane latency

Idle and reachability cells
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A link that has sent no cell for ``LNK_IDLE_INTERVAL`` cycles sends an idle cell (type 0,
length 0, header and trailer only), so the far end sees the current ``xoff`` and knows
the link is alive. A change of ``xoff`` also sends an idle cell at the next cell boundary
when no other cell is waiting. A link whose ``LINK_ENABLE`` bit is clear still sends idle
cells, which ``LNK_CELLS_OUT`` counts. A plane sends a reachability cell (type 4) on each
of its links: the header carries the plane number in ``src_adapter`` and length 16, and the
single payload beat is a bitmap in which bit a is set when the plane reaches adapter a.

Link flow control
~~~~~~~~~~~~~~~~~

Every header carries ``xoff``. When the adapter sets it, the plane must stop sending
data cells on that link within 64 beats of the header's trailer, and may keep sending
control, idle and reachability cells. When the plane sets it, the adapter
starts no data cell on that link later than 8 cycles after the beat that carried the
header, until a header arrives with ``xoff`` clear. A data cell already started
finishes, and control and idle cells keep flowing. The adapter acts on the ``xoff`` of
every header whose HEC is good.

Cell acceptance
~~~~~~~~~~~~~~~

A received cell is used when its HEC and CRC are good, its type is known and, for
unicast and control cells, ``dst_adapter`` equals ``ADAPTER_ID``. Every other cell is
dropped and counted on its link. A trailer with any bit above 31 set counts as a CRC
error. A header with a good HEC and a length above 256 counts as a header failure. A
data cell of length 0, a control or multicast control cell whose length is not 16 to 128
in steps of 16, a reachability cell whose length is not 16 and an idle cell with a length
count as misrouted. A multicast control cell is used whatever its ``dst_adapter``. ``LINK_ENABLE`` governs the transmit side only, so
cells received on a disabled link or plane are used like any other.

A plane is expected to send a reachability cell on each of its links at least once
every ``HLT_REACH_TIMEOUT`` cycles and right after block lock returns. A link comes
into service, at bring-up as after a fault, once it has block lock, has received a
reachability cell since lock returned, and has then received ``HLT_RETURN_HOLD`` cycles
without a HEC or CRC error. An error restarts the hold.

The reachability of a link is the bitmap of its last good reachability cell. The sprayer
sends a unicast cell or a control message only on a usable link whose reachability holds
the destination adapter, and a multicast cell only on a usable link whose reachability
holds every active adapter of the cell's group. Reachability ages out. When
``HLT_REACH_TIMEOUT`` cycles pass without a reachability cell (a cell in the last of them
is in time), the link's reachability is cleared. A link in service is then taken out as a
fault, and a link that is holding or out of service after a software removal waits for a
new reachability cell before its hold starts again. Reachability is also cleared when a
link is taken out for any fault. A ``HLT_REACH_TIMEOUT`` of 0 turns aging off.

Error rate
~~~~~~~~~~

A link in service is taken out when it sees ``HLT_ERROR`` threshold errors within one
error window. Each HEC error and each CRC error counts one, as in ``LNK_HEC_ERRORS`` and
``LNK_CRC_ERRORS``. Windows are consecutive runs of ``HLT_ERROR`` window cycles (0 counts
as 1) that start when reset ends, and every link's count is cleared at the end of each
window. A new window length takes effect at the next window end. The link is removed
as for a loss of block lock: it leaves the usable mask in the cycle after the error that
reaches the threshold, its queued cells are discarded, and ``LNK_DOWN`` counts once. It
then returns like any link after a fault, on a fresh reachability cell followed by a
clean hold. A threshold of 0 turns the check off.

Because windows are fixed, you cannot rely on the exact split of errors between two
windows. A link that sees 2 x threshold - 1 errors within any span of window cycles is
always taken out, and one that sees fewer than threshold errors within every span of
2 x window cycles is never taken out.

Restart handshake
~~~~~~~~~~~~~~~~~

Software gives the device a new restart number (``ADAPTER`` [15:8]) at every reset and then
sets ``RESTART_CONFIG`` [0]. The device and each peer then agree on the pair of numbers,
the epoch, under which cells and messages between them are valid, and each resets what it
holds for the other when it sees a new number. The rules of the handshake are given in the
credit protocol document (Restart). This section gives what you see at the links and
registers while the handshake is enabled.

The device keeps, for every adapter, the last restart number received from it with a
valid bit, whether the handshake with it is complete, and whether a peer reset is pending
or in progress for it. The adapter is open while the handshake is complete and no peer
reset is pending or in progress. The dispatcher sends no data cell and the credit
scheduler no grant to an adapter that is not open. A grant that the credit scheduler
issued while the adapter was open, but that reaches the links after it closed, is dropped
before it enters a link. It is counted in ``ECS_GRANTS`` and not in ``DSP_MESSAGES``. All of this state is
cleared when the enable is cleared and by reset.

Every unicast data cell and control cell that the device sends carries its own number in
``src_number`` and the number it holds for ``dst_adapter`` in ``dst_number`` (zero when
none is held). Multicast data cells and multicast control cells carry its own number and
zero. Idle and reachability cells carry zero in both.

The receiver number is taken when a cell enters the link, not when it leaves. A data cell
takes it when the link accepts the cell from the dispatcher, and a control cell when its
first message enters the link. A message joins an open control cell only while the record
of its peer is unchanged. A cell queued before a record changes therefore never leaves
under the new epoch, and after the change each link can still send the data cells it holds
(at most four) and the control cells it has packed (at most five) under the old number.

A received cell whose HEC and CRC are good is checked for its epoch before the rules of
Cell acceptance. A unicast data cell matches when a number is recorded for
``src_adapter``, ``src_number`` equals it and ``dst_number`` equals the device's own
number. A multicast data cell matches on ``src_number`` alone. A data cell that does not
match is dropped and counted in ``LNK_EPOCH_CELLS`` and in no other link counter. A control
cell that does not match is taken under the usual rules, but only its restart messages are
kept. Each of its other messages is dropped and counted in ``LNK_EPOCH_MESSAGES`` as it
arrives, even if the cell later fails its CRC. Multicast control, idle and reachability
cells are not checked.

The check is made once per cell. It uses ``RESTART_CONFIG`` [0] and the record of
``src_adapter`` as they stand in the cycle after the header beat is on ``link_rx_data``, and
its result holds for the whole cell even if the enable or the record changes before the
trailer. A cell whose header is on ``link_rx_data`` in the access phase of the write that
sets the enable, or later, is checked. A cell whose header comes earlier is taken whole as
with the handshake off, so none of its messages is counted in ``LNK_EPOCH_MESSAGES``.

Restart messages are taken from any control cell that passes Cell acceptance, whatever its
epoch, and go to the handshake unit through the received message path. The unit takes one
per cycle and counts it in ``RESTART_IN``. A restart message changes the record of its
sender from the sixth cycle after the trailer beat of its cell was on ``link_rx_data`` at
the earliest, later when other messages of that link or other restart messages wait ahead
of it. With a number that is new for the sender it
counts ``RESTART_NEW`` and raises ``IRQ_STATUS`` [9], and a stale one is dropped and counted
in ``RESTART_STALE``. While the handshake is off, restart messages are counted in
``MSG_DROPPED`` like any message type that is not handled. Which of the two applies
follows ``RESTART_CONFIG`` [0] in the cycle in which the link offers the message to the
message merge. That is the third cycle after the trailer beat was on ``link_rx_data`` at
the earliest, later when other messages of that link wait ahead of it. A restart message
offered in the access phase of the write that clears the enable is dropped without a
count.

The device sends restart messages on the control-cell path of the links, at most one per
cycle, each on one usable link whose reachability holds the peer, chosen round robin. A
restart message for which no such link exists is dropped without a count, because the
handshake repeats it. Each message sent is counted in ``RESTART_OUT``. The device sends
these messages:

* At every refresh time, a restart message that is not an answer to every adapter set in
  ``ACTIVE_ADAPTERS`` whose handshake is incomplete. The first refresh time is the first
  cycle with the enable set, and later ones follow every ``RESTART_CONFIG`` [31:16] cycles
  (0 counts as 1) while it stays set.
* For every restart message received that is not an answer and not stale, one answer.
  Answers to one adapter that have not left yet are merged into one, and a message that is
  not an answer, when one is due to the same adapter, replaces them.
* Nothing to an adapter while a peer reset is pending or in progress for it. Its messages
  wait and leave after the reset.

A peer reset asks the credit accounting, the dispatcher, the credit scheduler and the
reorder unit to reset their state for one adapter, one adapter at a time, and waits until
all four have finished before it starts the next. A new number from an adapter whose
reset is in progress makes the reset run once more for it afterwards. The four units and
what each resets are listed in the design document (Restart handshake).

A peer reset is bounded by ``RESTART_LIMIT``. Count the first cycle in which the reset
asks the units as cycle 1. If some unit has not reported done by cycle 16 x
``RESTART_LIMIT``, the reset ends with that cycle as if all four had finished, so no
request is held for longer than 16 x ``RESTART_LIMIT`` cycles. A unit that reports done in
that cycle is in time. Each unit that had not reported done is late. A late unit is asked
for no peer reset until it reports done, and that done counts for no reset. The handshake
then goes on as after any peer reset, so the adapter becomes open once its handshake is
complete, but the late unit may still hold state of the earlier epoch for it. A time-out
therefore means a unit is stuck, and you should reset the device. A ``RESTART_LIMIT`` of 0
turns the bound off. A new value applies from the next cycle, also to a reset in progress.

In the cycle in which a reset ends at its limit, ``RESTART_TIMEOUTS`` counts one and the
event raises ``IRQ_STATUS`` [12]. When that event is taken as the first error,
``ERR_FIRST`` [22:16] holds the adapter whose reset ended.

A peer reset that asks the credit accounting always lasts more than 4,096 cycles, because
the credit accounting visits each of the 4,096 unicast VOQs in a cycle of its own. With a
``RESTART_LIMIT`` from 1 to 255, such a reset therefore ends at its limit with the credit
accounting late. A reset that starts while the credit accounting is still late does not
ask it and can end in time. Use such a limit only to test the time-out path.

New numbers that arrive from one adapter while its reset is pending are merged into one
reset, so ``RESTART_TIMEOUTS`` never counts more time-outs than ``RESTART_NEW`` counts new
numbers. While the limit is 0, no reset ends at it. Once a new number has arrived while the
limit was from 1 to 255 and the enable was set, at least one reset ends at the limit,
provided both stay so.

You can read the state of one adapter through ``RESTART_PEER`` and
``RESTART_PEER_STATE``. Change ``ADAPTER`` [15:8] only while the enable is clear, and
enable the handshake again only with a number that every peer will see as new, because
clearing the enable forgets every record while the peers keep theirs. A peer reset in
progress when the enable is cleared still runs to its end.

Reorder and reassembly
~~~~~~~~~~~~~~~~~~~~~~

Cells are reordered per source in two contexts, one for unicast and one for multicast,
under the release rules of the credit and reorder protocol document. Multicast cells of a
source are numbered by a sequence that also counts the cells sent to other adapters, so
the gaps in a multicast context are normal and a multicast cell usually waits the skew
timeout. Numbers skipped in a multicast context are neither counted in ``ERO_SKIPPED``
nor reported to the credit scheduler.

A multicast context becomes unsynchronized after 16,384 cycles in which it has received
no cell and held no waiting cell. Its next cell rebases it like any unsynchronized
context: the release point is set one window below the cell, 1,023 numbers, and the cell
waits the skew timeout, so an earlier cell of the same source still in a slower plane is
stored and released first. Unicast contexts are never unsynchronized by idle time.

Reassembly keeps a context per source, local lane and class for unicast and per source
and class for multicast, so a multicast packet is reassembled whatever the lanes of its
cells.

Reorder and reassembly measure waiting time on a timer clock. After initialization the
clock advances by one in every cycle except these:

* a cycle that begins with a cell held at the reorder input by a window overrun,
* a cycle in which egress admission stalls or any link asserts ``xoff`` toward its plane,
  while the stop budget is above zero.

The stop budget bounds how long admission and link flow control can stop the clock. It is
zero at reset. In a cycle with neither an admission stall nor any ``xoff``, it is set to
``ERO_STOP_LIMIT``. In a cycle that the second item above stops, and that no overrun
stops, it falls by one. A hold that lasts without a break therefore stops the clock for at
most ``ERO_STOP_LIMIT`` cycles, and the clock then runs although the hold is still
asserted. A cell behind a gap then leaves when it has waited the skew timeout on that
clock, and the missing cell, if it arrives later, is dropped as late and counted in
``ERO_LATE``. A limit of zero makes the clock ignore admission stalls and ``xoff``.

With the 1,024-entry window, a 1.5 us skew takes 800 cycles of one cell per cycle from one
source, which leaves 224 cycles for timer stops. A longer stop cannot save a cell that
more than a window of later cells has overtaken, because the window overrun skips it. The
reset value is 65,535 cycles all the same, because with a limit of 224 lossless packets
are lost at full load of one-beat packets, where admission stalls and link flow control
hold cells in the planes for longer than that. Set a smaller limit only where the planes
cannot hold cells that long.

When the restart handshake resets its state for a peer, reorder frees every cell of that
peer that waits in its unicast and multicast windows without counting it, drops each partial
packet of the peer once in ``ERO_PACKET_DROPS``, and then makes both contexts unsynchronized,
so they rebase on the peer's next cell. Cells of the peer that arrive before the reset is
done are dropped and counted in ``ERO_LATE``. Other sources are not disturbed, apart from up
to 72 cycles in which no cell leaves reorder. A cell of the peer that left its window before
the reset began is reassembled as usual, so a packet whose last cell left by then is still
delivered.

A partial packet whose last cell reached reassembly at least ``ERO_REASSEMBLY``
timer-clock cycles ago is dropped, its slots are freed, and it is counted once in
``ERO_PACKET_DROPS``. Each reassembly context is checked once every 9,216 cycles, so the
drop follows that cell by between ``ERO_REASSEMBLY`` timer-clock cycles and that time
plus 9,280 cycles, and later when several timeouts fall due together. Later cells of the
dropped packet are freed without a further count, and the next packet of the context
starts afresh. A value of zero turns the timeout off.

While ``MC_PERMIT`` [0] is set, reassembly reports every multicast packet of a class set in
``LOSSLESS`` once to the permit unit, which answers the source with an ``MC_DONE`` message
for that class and the packet's first sequence number. A packet is reported when its last
cell completes it, and when it is dropped for any reason: a lost or late first, middle or
last cell (seen when a later cell of the context arrives), the reassembly timeout, or the
reset of the contexts of a restarted source. A packet of which no cell reaches reassembly
is never reported, and neither are the cells that reorder frees while it resets a
restarted source. Its source returns the permit when the lease of ``MCP_SOURCE_TIMES``
ends. Reports wait in a queue of 32, and reorder stops releasing cells while
fewer than 20 places are free, so no report is lost.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Writes need ``pstrb`` all
ones. A read of an unused address returns zero, and a write to it or to a read-only
register has no effect. Neither sets ``pslverr``, which is only set during reset and
initialization. Fields not listed read as zero.

.. list-table:: Configuration
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x42565801
     - Block identifier and version
   * - 0x0004
     - ``STATUS``
     - RO
     - 0x00000001
     - [0] initialization done (reads 1 whenever an access succeeds)
   * - 0x0008
     - ``ADAPTER``
     - RW
     - 0x00000000
     - [6:0] ``ADAPTER_ID``, [15:8] ``RESTART_NUMBER``
   * - 0x0010
     - ``CELL_CONFIG``
     - RW
     - 0x24000086
     - [1:0] cell size (0: 128, 1: 192, 2: 256 bytes), [3:2] credit size (0: 512,
       1: 1,024, 2: 2,048, 3: 4,096 bytes), [7:4] ``NUM_CLASSES`` (1 to 8), [29:16]
       ``MAX_PACKET`` in bytes (64 to 9,216)
   * - 0x0014
     - ``BREAKOUT``
     - RW
     - 0x00000000
     - [6:0] split tree, [15:8] ``LANE_ENABLE``
   * - 0x0018
     - ``LOSSLESS``
     - RW
     - 0x00000000
     - [7:0] lossless classes
   * - 0x001C
     - ``LINK_ENABLE``
     - RW
     - 0x00000000
     - [15:0] link enable, [23:16] plane enable
   * - 0x0020 to 0x002C
     - ``ACTIVE_ADAPTERS0`` to ``3``
     - RW
     - 0x00000000
     - Bit b of register r: adapter 32r + b is active
   * - 0x0030
     - ``ING_SCHED``
     - RW
     - 0x10010100
     - [7:0] strict classes, [15:8] unicast weight, [23:16] multicast weight, [31:24]
       burst in packets per service (1 to 255)
   * - 0x0034, 0x0038
     - ``ING_CLASS_WEIGHT0``, ``1``
     - RW
     - 0x01010101
     - Ingress WRR weight of class 4r + k in bits [8k+7:8k]
   * - 0x003C
     - ``ING_ADMIT``
     - RW
     - 0x00000012
     - [3:0] VOQ limit shift, [7:4] class limit shift
   * - 0x0040
     - ``ING_XOFF``
     - RW
     - 0x28003000
     - [14:0] pause XOFF level in slots, [30:16] XON level
   * - 0x0048
     - ``VCA_LIMIT``
     - RW
     - 0x00004000
     - [20:0] VOQ balance limit in bytes
   * - 0x004C
     - ``VCA_STEP``
     - RW
     - 0x00000400
     - [15:0] flow-status step in bytes
   * - 0x0050
     - ``VCA_TIMERS``
     - RW
     - 0x20001000
     - [15:0] aging time, [31:16] refresh period, both in cycles. A positive balance
       left on a drained VOQ is given up no earlier than the aging time after the VOQ
       drained, normally within a further 4,200 cycles. It can wait longer while a grant
       message arrives in every cycle, or when two VOQs fall due in one walker sweep. An
       aging time of 0 keeps the balance. The credit scheduler uses the refresh period to
       pace its walker.
   * - 0x0054
     - ``LNK_CONFIG``
     - RW
     - 0x00080100
     - [11:0] ``LNK_IDLE_INTERVAL`` in cycles, [21:16] control packing wait in cycles
   * - 0x0058
     - ``LNK_XOFF``
     - RW
     - 0x00003028
     - [7:0] receive-buffer XOFF level, [15:8] XON level, in free cells of the
       64-cell receive buffer. XOFF must stay at 40 or more to absorb the plane's
       reaction time.
   * - 0x005C
     - ``HLT_REACH_TIMEOUT``
     - RW
     - 0x00010000
     - [19:0] cycles without a reachability cell before a link is taken out, 0 to
       disable the check
   * - 0x0060
     - ``HLT_RETURN_HOLD``
     - RW
     - 0x00000400
     - [19:0] cycles of lock and clean reception before a link returns
   * - 0x0064
     - ``ERO_SKEW``
     - RW
     - 0x00000800
     - [15:0] skew timeout in cycles
   * - 0x0068
     - ``ERO_REASSEMBLY``
     - RW
     - 0x00010000
     - [19:0] reassembly timeout in timer-clock cycles, 0 to disable it
   * - 0x006C
     - ``ECS_SCHED``
     - RW
     - 0x04000000
     - [7:0] strict ports, [15:8] strict classes, [27:16] source quantum in bytes
   * - 0x0070 to 0x007C
     - ``ECS_PORT_QUANTUM0`` to ``3``
     - RW
     - 0x04000400
     - Quantum of lane 2r in [11:0] and of lane 2r + 1 in [27:16], bytes (zero counts as one)
   * - 0x0080 to 0x008C
     - ``ECS_CLASS_QUANTUM0`` to ``3``
     - RW
     - 0x04000400
     - Quantum of class 2r in [11:0] and of class 2r + 1 in [27:16], bytes (zero counts as one)
   * - 0x0090
     - ``ECS_FLOW_QUOTA``
     - RW
     - 0x00004000
     - [15:0] bytes an open flow may take while others wait
   * - 0x0094
     - ``ECS_QUEUE_THRESHOLD``
     - RW
     - 0x00000800
     - [13:0] output-queue threshold in slots. No grant goes to an output queue whose
       occupancy plus reservation is at or above this level.
   * - 0x0098
     - ``ECS_SLOW_THRESHOLD``
     - RW
     - 0x00001800
     - [13:0] global slow threshold in slots. Above it, occupancy plus reservation
       allows at most one grant attempt every four cycles.
   * - 0x009C
     - ``ECS_STOP_THRESHOLD``
     - RW
     - 0x00001E00
     - [13:0] global stop threshold in slots
   * - 0x00A0
     - ``ECS_OVERSPEED``
     - RW
     - 0x00000010
     - [7:0] port shaper overspeed in sixteenths of the port's host-bus share
   * - 0x00A4
     - ``EPS_STRICT``
     - RW
     - 0x00000000
     - [7:0] strict classes at host transmit
   * - 0x00A8, 0x00AC
     - ``EPS_CLASS_WEIGHT0``, ``1``
     - RW
     - 0x01010101
     - Host transmit WRR weight of class 4r + k in bits [8k+7:8k]
   * - 0x00B0
     - ``ING_LIMITS``
     - RW
     - 0x00000000
     - [14:0] guaranteed queue and class limit in slots, [15] lossy limits enabled,
       [2c+17:2c+16] extra limit shift of class c
   * - 0x00B4
     - ``ING_HEADROOM``
     - RW
     - 0x00000400
     - [14:0] lossless headroom above the XOFF level, in slots
   * - 0x00B8
     - ``ING_RESERVE``
     - RW
     - 0x00000400
     - [14:0] lossless reserve in free slots, which lossy packets never take
   * - 0x00BC
     - ``ERO_STOP_LIMIT``
     - RW
     - 0x0000FFFF
     - [15:0] largest number of cycles that admission stalls and link flow control can
       stop the reorder timer clock in a row
   * - 0x00C0
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - One bit per cause, set by the event and cleared by writing one (see Errors)
   * - 0x00C4
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - Enable of each ``IRQ_STATUS`` bit
   * - 0x00C8
     - ``ERR_FIRST``
     - RO, W1C [31]
     - 0x00000000
     - [31] valid, [22:16] adapter of the peer reset (cause 12 only), [11:8] cause bit of
       the first event since the last clear, [3:0] lowest link that raised it (link causes
       only). Fields that do not apply to the cause read zero. Writing one to [31] clears
       the record, and an event in the same cycle is recorded as the new first
   * - 0x0100 to 0x010C
     - ``MC_ADAPTERS0`` to ``3``
     - RW
     - 0x00000000
     - Staged adapter set of a multicast group. Bit b of register r: adapter 32r + b
   * - 0x0110
     - ``MC_LANES``
     - RW
     - 0x00000000
     - [7:0] staged local lane set of a multicast group (first lanes of local ports)
   * - 0x0114
     - ``MC_WRITE``
     - WO
     - 0x00000000
     - [11:0] group. A write copies the staged adapter and lane sets into that group's entry
   * - 0x01C0 to 0x01CC
     - ``ECS_PORT_RATE0`` to ``3``
     - RW
     - 0x00000000
     - Grant rate of the port at lane 2r in [11:0] and at lane 2r + 1 in [27:16], in
       1/256 of a lane (0.0625 bytes per cycle). Zero selects the host-bus share times
       ``ECS_OVERSPEED``
   * - 0x01D0
     - ``ECS_LINK_THROTTLE``
     - RW
     - 0x00000101
     - [4:0] number of link receive buffers asserting ``xoff`` at which grant attempts
       slow to one every four cycles, [12:8] the number at which they stop. Zero turns
       either throttle off
   * - 0x01D4
     - ``MC_PERMIT``
     - RW
     - 0x00040000
     - Lossless multicast permits. [0] enable, [14:8] home adapter that holds the pool,
       [19:16] permits in the pool per lossless class, [20] no reset wait at the home.
       Every adapter must hold the same value, and it may change only while no lossless
       multicast is in flight. Enable the home first. While permits are on the credit
       scheduler keeps pool x (classes set in ``LOSSLESS``) x (slots of one maximum
       packet) out of the unicast room. Permits turn on or off within four cycles of a
       write that changes [0], the pool, ``LOSSLESS`` or ``CELL_CONFIG``, and they stay
       off while the pool does not fit (see ``MCP_STATUS``)
   * - 0x01D8
     - ``MCP_SOURCE_TIMES``
     - RW
     - 0x01804040
     - Permit times at the source in ticks of 256 cycles, 0 turning a time off: [7:0]
       unbound hold, [15:8] send limit, [31:16] lease
   * - 0x01DC
     - ``MCP_HOME_LEASE``
     - RW
     - 0x00000240
     - [15:0] home lease of a permit in ticks of 256 cycles, 0 for no take-back and no
       reset wait
   * - 0x01E0
     - ``MCP_FREE``
     - RO
     - 0x44444444
     - Free permits of class c at the home in [4c+3:4c]. The pool size of ``MC_PERMIT``
       for every class while permits are off or the adapter is not the home
   * - 0x01E4
     - ``MCP_STATUS``
     - RO
     - 0x00000004
     - [0] permits on, [1] pool refused (``MC_PERMIT`` [0] set with a pool over 4,096
       slots), [2] reset wait of the home running, [29:16] pool slots (pool x lossless
       classes x slots of one maximum packet), counted whether or not [0] is set
   * - 0x0400 to 0x05FC
     - ``ECS_SOURCE``
     - RW
     - 0x00000000
     - One entry per source adapter at 0x0400 + 4 x source: [11:0] DWRR quantum in bytes
       (zero selects the source quantum of ``ECS_SCHED``), [16] strict
   * - 0x00D0
     - ``EGR_OCCUPANCY``
     - RO
     - 0x00000000
     - [13:0] egress buffer slots in use
   * - 0x00D4
     - ``EGR_HIGH_WATER``
     - RO
     - 0x00000000
     - [13:0] largest ``EGR_OCCUPANCY`` since reset or since the last write to this
       register, which restarts it at the current occupancy
   * - 0x00D8
     - ``ING_OCCUPANCY``
     - RO
     - 0x00000000
     - [14:0] ingress buffer slots in use, from the cycle a slot is taken until it is
       back on the free list, dropped packets included
   * - 0x00DC
     - ``ING_HIGH_WATER``
     - RO
     - 0x00000000
     - [14:0] largest ``ING_OCCUPANCY`` since reset or since the last write to this
       register, which restarts it at the current occupancy
   * - 0x00E0
     - ``ING_SHARED_XOFF``
     - RW
     - 0x08400440
     - [14:0] shared pause XOFF level, [30:16] shared XON level, both in free slots
   * - 0x00E4
     - ``EGR_LANE_BUSY``
     - RO
     - 0x00000000
     - [7:0] bit l is set while a packet toward lane l waits in an output queue or is
       being read from the egress buffer to be sent or dropped
   * - 0x0180
     - ``HLT_ERROR``
     - RW
     - 0x20010000
     - [19:0] error window in cycles, [31:24] error threshold, 0 to disable the check
   * - 0x0184
     - ``LINK_STATUS``
     - RO
     - 0xFFFF0000
     - [15:0] link in service, [31:16] link drained
   * - 0x018C
     - ``RESTART_CONFIG``
     - RW
     - 0x10000000
     - [0] restart handshake enabled, [31:16] refresh interval in cycles
   * - 0x0190
     - ``RESTART_PEER``
     - RW
     - 0x00000000
     - [6:0] adapter shown in ``RESTART_PEER_STATE``
   * - 0x0194
     - ``RESTART_PEER_STATE``
     - RO
     - 0x00000000
     - Handshake state of the adapter in ``RESTART_PEER``: [7:0] recorded restart number,
       [8] number recorded, [9] handshake complete, [10] peer reset pending or in
       progress, [11] open (bit 9 set and bit 10 clear). A read shows the state in its
       setup phase, for the adapter written by an earlier access. While the handshake is
       disabled it reads zero, except bit 10 for a peer reset that was running when the
       enable was cleared
   * - 0x0198
     - ``RESTART_LIMIT``
     - RW
     - 0x00001000
     - [15:0] time limit of one peer reset in steps of 16 cycles, 0 for no limit
   * - 0x01A0
     - ``EOQ_MC_ADMIT``
     - RW
     - 0x20002000
     - [13:0] multicast drop threshold, [29:16] multicast congestion threshold, both in
       egress slots per class
   * - 0x0188
     - ``MC_PAUSE``
     - RW
     - 0x10000400
     - [15:0] multicast pause refresh interval, [31:16] expiry, both in cycles
   * - 0x01B0
     - ``DSP_HOLD_DOWN``
     - RW
     - 0x00010000
     - [19:0] cycles that a multicast cell waits for a link covering its group before
       the rest of its packet is dropped, and that a permit message waits on its lane for
       a link reaching its peer
   * - 0x01B4
     - ``DSP_FLUSH_HOLD``
     - RW
     - 0x00000000
     - [23:0] hold-down of the unreachable flush in cycles, 0 to turn the flush off

Scheduling registers follow the same rules at both ends. Among strict classes the highest
class number is served first. Weighted classes share by deficit round robin, with a
quantum of 16 KiB per weight unit at the ingress and one packet per weight unit at host
transmit, and a weight of zero counts as one. The split between unicast and multicast of
``ING_SCHED`` is a deficit round robin of the same kind, charged with the length of each
packet as its first cell leaves the buffer manager, and holds its weights while both kinds
have traffic waiting. At the ingress a strict class, or a class or kind that still has
credit when the others have spent theirs, keeps its turn while its queue's service ends
and its token returns, for up to 32 cycles after a unicast service and with no limit after
a multicast one. A weighted unicast class keeps it only against classes that owe a full
quantum, because in the meantime a busy weighted unicast class that owes less than one
quantum takes the turn, bounded by the burst, and is charged for it as usual. The
ingress burst of ``ING_SCHED`` bounds the packets of one VOQ service, and zero counts as
one. A queue that no other requester could follow at any level (no
other queue of its class has a token or a service open, and no other class or kind has a
token and credit for the next turn) is served with no packet bound. That service gives way
at a packet boundary, after at least one packet, as soon as another request waits. The sprayer charges each link the
bytes of the header, payload beats and trailer of every cell it sends there. A control
message whose destination no usable link reaches is dropped without a count, because
running totals repair it once a link returns. Permit messages (types 5 to 8) have a lane
of their own beside the lanes of flow status and grants. A permit message waits on it for
a link that reaches its peer for up to ``DSP_HOLD_DOWN`` cycles and is then dropped
without a count, while grants and flow status go on. Only permit messages wait behind it.
The grant and permit lanes take turns for the link choice while both have a message, so
together they send at most one message per cycle.

Within one output queue, a strict source is served before every weighted source and keeps
the turn for as long as it needs credit, and the flow quota applies to it too. Weighted
sources share by deficit round robin with their own quanta. Among strict sources the one
that became active last goes first. A strict source that is refused for lack of room goes
to the back of the queue until it is next served.

The credit scheduler shapes the bytes that its grants bring to each local port, not the
credit they carry, so a port of sparse flows whose packets use a small part of each credit
still reaches its rate. A lane of a port is worth 16 bytes per cycle (68.2 Gb/s, an eighth
of the host transmit bus), so a port of n lanes with a zero ``ECS_PORT_RATE`` field
receives at most n x 16 x ``ECS_OVERSPEED``/16 bytes per cycle. To shape a port at its
Ethernet rate, program its rate field, for example 375 for 100 Gb/s. Over any window of w
cycles the unicast payload that arrives for one port stays within its rate times w plus 40
credits, plus the bytes by which sources overdraw their credit with their last packet. All
grants together bring at most one cell per cycle plus a burst of 128 cells and one credit.
The cells of a grant are estimated from the bytes and cells that a flow has reported and
that have not yet arrived, so this bound holds for flows whose packet sizes do not change
abruptly. Grants do not follow the links in service. When the links in service carry less
than the shaped port rates, program ``ECS_PORT_RATE`` to what they carry, or cells wait in
the planes and behind link flow control.

``irq`` is high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. An event
in the same cycle as a write of one to its status bit leaves the bit set.

Port map
~~~~~~~~

The port map has 512 entries at 0x2000 + 4 x port. Each entry is read-write with reset
value zero: [10] valid, [9:3] destination adapter, [2:0] first lane of the port at that
adapter. A host packet takes its entry on its first beat. A write whose access phase is
in cycle t is seen by first beats in cycle t + 1 and later, and earlier first beats use
the old entry.

A VOQ sends its flow status to the adapter and lane of the entry that its most recently
appended packet took. After a move it therefore reports to the old destination until the
first packet that takes the new entry is appended, and to the new destination from then
on. Grant messages are applied to the VOQ of their port and class, whichever adapter sends
them. The VOQ keeps its running totals across a move, and the new destination takes each
of them only when it is ahead of the same total of its flow for this adapter, lane and
class by less than 2^23, as the credit protocol document requires of every pair of totals
that are compared. A VOQ whose totals are behind that flow's gets no grant. The sequence
under Moving a port-map entry keeps to this rule.

Host statistics
~~~~~~~~~~~~~~~

Every beat taken on the host receive bus and every beat sent on the host transmit bus
is counted per lane and class in 64-bit counters of packets and bytes. The lane is
``hrx_tid`` or ``htx_tdest``, the class is taken from the first beat of the packet, the
bytes are the ones set in ``tkeep``, and a packet counts on its last beat. Receive
counters include packets that host receive drops later. The counters wrap at 2^64.

Counter entry ``8 x lane + class`` is at 0x3000 + 16 x entry for receive and 0x3400 + 16 x
entry for transmit, with packets at offset 0x0 (low word) and 0x4 (high word) and bytes
at 0x8 and 0xC. A read of a low word also keeps the high word of the same counter, and
the next read of any high-word offset returns that kept word, so you read a consistent
64-bit value by reading the low word and then the high word. A beat is included in reads
whose setup phase is at least 72 cycles after it.

Reorder statistics per source
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Reorder counts four events per source adapter in 64-bit counters that start at zero at
reset and wrap at 2^64. Counter entry ``4 x source + event`` is at 0x4000 + 8 x entry, with
the low word at offset 0x0 and the high word at 0x4. The read rule of the host statistics
applies: a read of a low word keeps the high word of the same counter, and the next read of
any high-word offset in either statistics region returns that kept word. Read the low word
and then the high word to get a consistent 64-bit value.

.. list-table::
   :header-rows: 1

   * - Event
     - Name
     - Counts
   * - 0
     - late
     - Cells of the source dropped below the release point or as duplicates of a waiting
       cell, in its unicast and multicast contexts
   * - 1
     - skipped
     - Sequence numbers skipped in the unicast context of the source
   * - 2
     - timed out
     - Cells of the unicast context released past a gap because they had waited the skew
       timeout. A cell released past a gap because it lay below an overrun target is not
       counted.
   * - 3
     - overrun
     - Window overruns in the unicast and multicast contexts of the source

A per-source count includes an event in reads whose setup phase is at least 140 cycles
after the event. The late, skipped and overrun counts of all sources therefore add up,
modulo 2^32, to ``ERO_LATE``, ``ERO_SKIPPED`` and ``ERO_OVERRUNS`` once reorder has seen no
event for 140 cycles.

Multicast groups
~~~~~~~~~~~~~~~~

The group table has 4,096 entries. Each holds the set of adapters that receive the group
(the device itself included, when its own ports are members) and the set of local lanes
that transmit it at this adapter. Every entry is empty after initialization. You write an
entry by setting ``MC_ADAPTERS0`` to ``3`` and ``MC_LANES`` and then writing the group
number to ``MC_WRITE``. The entry changes whole in the cycle after that access, so a
reader never sees half of it. The table cannot be read back through APB, so software must
keep its own copy.

At the egress, a multicast packet is sent once on every local port whose first lane is in
the lane set of its group and that is enabled. The lane set is read when the whole packet
has been reassembled, so a write to the entry affects packets that complete later. Lanes
that are not the first lane of an enabled port are ignored, and a packet with no port left
is freed without being sent. The copies on different ports are independent and may
interleave with each other and with other packets.

The egress counts the slots held by multicast cells of each class, from the cycle after a
cell is admitted until its slot is freed. When a multicast packet of a lossy class (its bit
clear in ``LOSSLESS``) has been reassembled while the count of its class is
above the drop threshold of ``EOQ_MC_ADMIT``, the packet is dropped whole and its slots are
freed. Multicast of a lossless class is never dropped by this rule. A class whose count is
above the congestion threshold is reported as congested toward the link layer, which turns
it into multicast backpressure. Both comparisons use the count as it stood three cycles
earlier, so a cell admitted in cycle t first counts in decisions of cycle t + 3. The reset
values of 8,192 keep both rules off.
A multicast cell leaves the device only on a usable link whose reachability holds every
adapter of its group that is also set in ``ACTIVE_ADAPTERS``. The sprayer reads the entry
when it takes the first cell of a packet from the buffer, and every cell of the packet
uses that entry. An ``MC_WRITE`` whose access phase is in cycle t is seen by packets whose
first cell is taken in cycle t + 1 or later, and earlier packets use the old entry.

A multicast cell also waits in the sprayer, and holds up every cell behind it, while an
adapter of its group that is set in ``ACTIVE_ADAPTERS`` is not open (see Restart
handshake). The device itself counts here when it is in the group. This wait is not
bounded by ``DSP_HOLD_DOWN`` and drops nothing, so lossless multicast survives the
handshake that follows a reset.

A multicast cell that no usable link covers waits in the sprayer, and holds up every cell
behind it, for ``DSP_HOLD_DOWN`` cycles. Its packet is then dropped from that cell on and
counted once in ``DSP_MC_DROPS``. Cells of the packet that had already left stay sent, and
the dropped cells keep the multicast sequence numbers they were given, so receivers see
a gap. A link that comes to cover the group during the wait takes the cell.

While ``MC_PERMIT`` [0] is set, a multicast packet of a lossless class leaves the buffer
only while the adapter holds an unbound permit of its class, and each permit starts one
packet. The permit is bound to the packet when its first cell leaves the sprayer. The
bind names the class, the sequence number of the first cell and the adapters set both in
the group's adapter set and in ``ACTIVE_ADAPTERS``. A first cell that is dropped after
``DSP_HOLD_DOWN`` or by the send limit binds its permit with no adapters. When the send
limit of the permit ends before the packet's last cell has left, the sprayer drops that
packet's cells from the one in its output stage on, as for the hold-down, but does not
count the packet in ``DSP_MC_DROPS``. Multicast of lossy classes does not take permits.

Unreachable flush
~~~~~~~~~~~~~~~~~

An adapter set in ``ACTIVE_ADAPTERS`` that no usable link reaches is timed by the
dispatcher in steps of 256 cycles. Once the hold-down of ``DSP_FLUSH_HOLD`` has passed,
the adapter is flushed: its bit of the flush vector is set, ``DSP_FLUSHES`` counts one and
``IRQ_STATUS`` [10] is raised. With the hold-down rounded up to whole steps (H = 256 x
ceil(``DSP_FLUSH_HOLD`` / 256)), the flush starts between H + 1 and H + 258 cycles after
the last cycle in which a usable link reached the adapter, and the count follows it by up
to 130 cycles. It ends two
cycles after a usable link reaches the adapter again, and a later loss starts the
hold-down afresh. A value of 0 turns the flush off and clears the vector.

While an adapter is flushed, the dispatcher drops each unicast cell for that adapter that
reaches its output stage, lossless classes included, instead of holding the cells behind
it. The buffer manager drops the packets of the VOQs toward that adapter whole, as the
Errors table gives (``IBM_FLUSHED``), and credit accounting charges them to the balance of
their VOQ (``VCA_FLUSH_CHARGES``) as the credit protocol document gives. A unicast cell for
an adapter that is not flushed and that no usable link reaches waits in the output stage
and holds up every cell behind it, so the hold-down bounds how long an unreachable
destination can stop other traffic. Traffic to other destinations is not affected by the
flush.

A peer that is not open (see Restart handshake) gets no data cell. A unicast cell for it,
or a multicast cell of a group that holds it, waits in the output stage and holds up the
cells behind it until the peer is open again.

Counters
~~~~~~~~

Counters are 32 bits, read only, start at zero at reset, count every event and wrap.
Read differences to get rates. An event is included in reads whose setup phase is at
least two cycles after it. A host packet is received in the cycle in which its last beat
is taken, and a packet that host receive drops is dropped two cycles later, so its drop
counter includes it in reads set up four cycles after that beat.

.. list-table:: Global counters at 0x1000 + 4 x index
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``HRX_PACKETS``
     - Host packets received, good or bad
   * - 1
     - ``HRX_DROP_LENGTH``
     - Packets dropped for length or ``hrx_tkeep``
   * - 2
     - ``HRX_DROP_PORT``
     - Packets dropped for an invalid port-map entry or a disabled source lane
   * - 3
     - ``HRX_DROP_CLASS``
     - Packets dropped for a class at or above ``NUM_CLASSES``
   * - 4
     - ``HRX_DROP_GROUP``
     - Multicast packets dropped because the adapter set of their group is empty
   * - 5
     - ``HRX_DROP_ERROR``
     - Packets dropped for the error flag
   * - 6
     - ``HRX_DROP_BUFFER``
     - Packets dropped for lack of a free cell slot
   * - 7
     - ``IBM_ENQUEUED``
     - Packets appended to a queue
   * - 8
     - ``IBM_DISCARDED``
     - Packets discarded as a chain
   * - 9
     - ``VCA_GRANTS``
     - Grant messages received
   * - 10
     - ``VCA_GRANTS_STALE``
     - Grant messages with no effect
   * - 11
     - ``VCA_CLAMPED``
     - Grants clamped at the balance limit
   * - 12
     - ``VCA_STATUS``
     - Flow-status messages handed to the dispatcher, including those it drops because
       no link reaches the destination
   * - 13
     - ``DSP_CELLS``
     - Data cells sent to the links
   * - 14
     - ``DSP_PACKETS``
     - Packets whose last cell was sent to the links
   * - 15
     - ``DSP_MESSAGES``
     - Control messages sent to the links
   * - 16
     - ``MSG_DROPPED``
     - Received messages of a type not handled
   * - 17
     - ``ERO_LATE``
     - Cells dropped below the release point or as duplicates of a waiting cell
   * - 18
     - ``ERO_SKIPPED``
     - Sequence numbers skipped as lost, including those that the release point passes at
       a rebase or a window overrun
   * - 19
     - ``ERO_PACKET_DROPS``
     - Packets dropped for a missing or mismatched cell
   * - 20
     - ``ERO_OVERRUNS``
     - Window overruns
   * - 21
     - ``EOQ_CELLS``
     - Cells admitted to the egress buffer
   * - 22
     - ``EOQ_PACKETS``
     - Packets appended to an output queue, each multicast copy counted
   * - 23
     - ``EOQ_STALLS``
     - Cycles in which a cell waited for a slot, counting cycles in which the only free
       slots were in a sub-bank being read
   * - 24
     - ``ECS_GRANTS``
     - Grant messages sent, answers to flow status and polls included
   * - 25
     - ``ECS_STATUS``
     - Flow-status messages received
   * - 26
     - ``ECS_STATUS_STALE``
     - Flow-status messages with no effect
   * - 27
     - ``EPS_PACKETS``
     - Packets sent to the host
   * - 28
     - ``IBM_DROP_VOQ``
     - Lossy packets refused at their queue limit
   * - 29
     - ``IBM_DROP_CLASS``
     - Lossy packets refused at their class limit
   * - 30
     - ``IBM_DROP_HEADROOM``
     - Lossless packets refused because their source lane and class used up the headroom
   * - 31
     - ``DSP_MC_DROPS``
     - Multicast packets dropped because no link covered their group
   * - 32
     - ``RESTART_IN``
     - Restart messages taken by the handshake unit
   * - 33
     - ``RESTART_NEW``
     - Restart messages with a new number
   * - 34
     - ``RESTART_STALE``
     - Restart messages dropped as stale
   * - 35
     - ``RESTART_OUT``
     - Restart messages handed to a link, answers included
   * - 36
     - ``DSP_FLUSHES``
     - Active adapters that became flushed after their hold-down
   * - 37
     - ``VCA_AGED``
     - Balances of drained VOQs given up by credit aging
   * - 38
     - ``VCA_REFRESH``
     - Flow-status messages requested again by the refresh walker, for a VOQ that is
       needy or waits for an echo
   * - 39
     - ``IBM_FLUSHED``
     - Unicast packets dropped whole because the unreachable flush held their destination
       adapter. A drop at the append and one in the service engine in the same cycle are
       counted one cycle apart
   * - 40
     - ``MCP_GIVEN``
     - Permits given by the home, those to the adapter itself included
   * - 41
     - ``MCP_UNMATCHED``
     - Permit messages with no effect (see the credit protocol document, Lossless
       multicast permits), and done reports from reassembly lost to a full queue
   * - 42
     - ``RESTART_TIMEOUTS``
     - Peer resets ended by ``RESTART_LIMIT`` with a unit late
   * - 43
     - ``VCA_TOPUPS``
     - Credit top-ups sent to the service engine for a VOQ whose token is out, whether
       or not the engine still holds a service of that VOQ
   * - 44
     - ``VCA_ECHO_WAITS``
     - Services that end with packets left in their unicast VOQ and a positive balance,
       but with no echo of the next packet, so the token stays with credit accounting
       until a grant message raises the echo. Services that dropped packets for an
       unreachable flush are not counted.
   * - 45
     - ``VCA_FLUSH_CHARGES``
     - Charges of the packets that one service dropped for an unreachable flush to the
       balance of their VOQ
   * - 46
     - ``VCA_RESTARTS``
     - VOQs whose totals and balance a peer restart set back, one for each VOQ toward
       the restarting peer that has held a packet since reset
   * - 47
     - ``MCP_EXPIRED``
     - Permits that this adapter as a source returned because a time ran out: an unbound
       permit at the end of its unbound hold, or a bound permit at the end of its lease
       with members not cleared
   * - 48
     - ``MCP_TAKEN_BACK``
     - Permits that this adapter as the home took back at the end of their home lease
   * - 49
     - ``MCP_CUTS``
     - Lossless multicast packets of this adapter whose send limit ended before their last
       cell left
   * - 50
     - ``EPS_DROPS``
     - Packets dropped at host transmit because their port's first lane was clear or their
       lane was not a first lane, each multicast copy counted

Several permit events of one tick reach ``MCP_EXPIRED``, ``MCP_TAKEN_BACK`` and
``MCP_CUTS`` one per cycle, so such a count can follow its event by up to 256 cycles.

.. list-table:: Link counters at 0x1100 + 0x40 x link + 4 x index
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``LNK_CELLS_OUT``
     - Cells sent, of every type
   * - 1
     - ``LNK_CELLS_IN``
     - Cells received and used, idle and reachability cells included
   * - 2
     - ``LNK_HEC_ERRORS``
     - Expected headers that failed the HEC, once per loss of cell delineation. Beats
       passed over while hunting are not counted.
   * - 3
     - ``LNK_CRC_ERRORS``
     - Cells that failed the CRC
   * - 4
     - ``LNK_MISROUTED``
     - Cells for another adapter or of unknown type
   * - 5
     - ``LNK_MSG_DROPPED``
     - Received messages lost to a full message buffer
   * - 6
     - ``LNK_FLUSHED``
     - Queued cells discarded when the link was taken out
   * - 7
     - ``LNK_DOWN``
     - Times a fault took the link out of service
   * - 8
     - ``LNK_RX_OVERFLOW``
     - Data cells lost to a full receive buffer, which the XOFF level must prevent
   * - 9
     - ``LNK_EPOCH_CELLS``
     - Data cells dropped for their epoch
   * - 10
     - ``LNK_EPOCH_MESSAGES``
     - Messages other than restart messages dropped for the epoch of their control cell

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB write to a port-map entry while host packets look it up
     - Exact by cycle, as given in the port-map section.
   * - APB write to a configuration register under traffic
     - The new value applies from the next cycle, except where a level derived from it is
       registered first. First beats are decided on ``ING_RESERVE``, ``ING_HEADROOM``, the
       XOFF level of ``ING_XOFF``, the class shift of ``ING_ADMIT`` and ``ING_LIMITS``
       [14:0] and [31:16] from the third cycle after the write's access phase, and on
       ``ING_LIMITS`` [15] from the second. A first beat in an earlier cycle is decided on
       the old value, in both directions. The *C* of admission follows ``MAX_PACKET`` from
       the fifth cycle. The queue limit follows the VOQ shift of ``ING_ADMIT`` and
       ``ING_LIMITS`` [14:0] and [31:16] from the second cycle, and so do the decisions of
       ``EOQ_MC_ADMIT``, ``ECS_QUEUE_THRESHOLD`` and ``ECS_STOP_THRESHOLD``. The refresh
       interval of ``RESTART_CONFIG`` takes effect at the next refresh time and the error
       window of ``HLT_ERROR`` at the next window end. Cell size, credit size, class count,
       breakout of a lane group and adapter ID may only be changed while the affected
       traffic is stopped and drained, following the sequences below.
   * - Counter event and read of that counter in one cycle
     - The read returns the value before the event, as for any event less than two
       cycles before the setup phase.
   * - Interrupt event and write of one to its status bit in one cycle
     - The bit stays set.
   * - Packets of two ports ending in one cycle
     - Cannot happen, one beat arrives per cycle.
   * - Two packets of one queue ending back to back
     - The second is admitted or refused at the queue limit with the first already
       counted, whatever the first decision was.
   * - Packets of one class or source lane starting in consecutive cycles
     - Each is decided on counts up to two cycles old. The buffer rule counts every lossy
       packet in progress at *C* cells, the class limit only the cells already taken.
   * - Host cell writes and a cell read in one buffer sub-bank
     - Cannot happen. Slots are given out only in sub-banks that are not read in the
       cycle of the write, and two cells of one beat go to two sub-banks.
   * - Enqueue and service of one VOQ in one cycle
     - Both take effect. Whether the new packet joins that service is free, and packets
       always leave a VOQ in arrival order.
   * - Grant, enqueue and service of one VOQ or of three VOQs in one cycle
     - All take effect without a stall, and the balance is the same in every order.
   * - A grant arriving just after its VOQ drains
     - The balance is kept for the next packet of that VOQ, which can use it once a
       grant message echoes that packet. A balance still unused after the aging time of
       ``VCA_TIMERS`` is given up and reported as aged.
   * - Two messages for one flow that two links offer to the message merge in one cycle
     - They are applied one after the other in a free order. Since each carries running
       totals, the state is the same in every order, but the stale count can depend on
       the order.
   * - Cells of one source on several links in one cycle
     - Admitted in a free order and restored to sequence order by reorder.
   * - ``FREE`` of a permit and the end of its home lease in one cycle
     - The ``FREE`` matches and the permit is not counted as taken back.
   * - The last ``MC_DONE`` of a bound permit and the end of its lease in one cycle
     - The ``MC_DONE`` matches and the permit is not counted as expired.
   * - A bind and the end of the unbound hold of the permit it takes in one cycle
     - The bind takes the permit, and its send limit starts.

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - Action
     - Counter
   * - Host packet too short or long, bad ``hrx_tkeep``
     - Drop the packet
     - ``HRX_DROP_LENGTH``
   * - Invalid port-map entry or disabled source lane
     - Drop the packet
     - ``HRX_DROP_PORT``
   * - Class at or above ``NUM_CLASSES``
     - Drop the packet
     - ``HRX_DROP_CLASS``
   * - Multicast group with an empty adapter set
     - Drop the packet
     - ``HRX_DROP_GROUP``
   * - Error flag on the last beat
     - Drop the packet
     - ``HRX_DROP_ERROR``
   * - No free ingress cell slot
     - Drop the packet
     - ``HRX_DROP_BUFFER``
   * - Lossy packet over its queue or class limit
     - Drop the packet
     - ``IBM_DROP_VOQ``, ``IBM_DROP_CLASS``
   * - Lossless packet over its headroom
     - Drop the packet, interrupt
     - ``IBM_DROP_HEADROOM``
   * - Unicast packet toward an adapter that the unreachable flush holds
     - Drop the packet whole when it joins its queue or, when it is already queued, when
       its queue is next served, lossless classes included. A packet whose first cell has
       left is finished.
     - ``IBM_FLUSHED``
   * - Header check failure
     - Hunt for the next good header, discarding beats
     - ``LNK_HEC_ERRORS``
   * - CRC failure
     - Drop the cell
     - ``LNK_CRC_ERRORS``
   * - Cell for another adapter, unknown type
     - Drop the cell
     - ``LNK_MISROUTED``
   * - Received message buffer full
     - Drop the message, the next one repairs it
     - ``LNK_MSG_DROPPED``
   * - Cell arriving below the release point
     - Drop the cell
     - ``ERO_LATE``
   * - Sequence number missing for the skew timeout
     - Skip it
     - ``ERO_SKIPPED``
   * - Packet with a missing or mismatched cell
     - Drop that packet only
     - ``ERO_PACKET_DROPS``
   * - Packet toward a port whose first lane is clear, or toward a lane that is not a
       first lane
     - Drop the packet, or the copy of a multicast packet
     - ``EPS_DROPS``
   * - Partial packet without a new cell for ``ERO_REASSEMBLY``
     - Drop that packet only
     - ``ERO_PACKET_DROPS``
   * - Stale or duplicate grant or flow-status totals
     - No effect
     - ``VCA_GRANTS_STALE``, ``ECS_STATUS_STALE``
   * - Grant beyond the balance limit
     - Clamp, report the excess as aged
     - ``VCA_CLAMPED``
   * - Loss of block lock, error rate over threshold, reachability timeout
     - Take the link out, discard its queued cells
     - ``LNK_DOWN``, ``LNK_FLUSHED``
   * - Data cell of another epoch
     - Drop the cell
     - ``LNK_EPOCH_CELLS``
   * - Message of another epoch, restart messages excepted
     - Drop the message
     - ``LNK_EPOCH_MESSAGES``
   * - Restart message with a new number
     - Reset all state for that adapter, answer after the reset, interrupt
     - ``RESTART_NEW``
   * - Stale restart message
     - Drop the message
     - ``RESTART_STALE``
   * - Peer reset not done within ``RESTART_LIMIT``
     - End the reset, ask no late unit again until it reports done, interrupt
     - ``RESTART_TIMEOUTS``
   * - Active adapter that no usable link reaches for ``DSP_FLUSH_HOLD``
     - Flush the queues toward it, as given under Unreachable flush
     - ``DSP_FLUSHES``
   * - ``MC_PERMIT`` [0] set with a pool over 4,096 slots
     - Keep permits off, set ``MCP_STATUS`` [1]
     - None

Each error of the table above raises a cause bit of ``IRQ_STATUS``, except these, which
raise none: lossy packets over their queue or class limit (``IBM_DROP_VOQ``,
``IBM_DROP_CLASS``), packets dropped by the unreachable flush (``IBM_FLUSHED``), skipped
sequence numbers (``ERO_SKIPPED``), cells and messages of another epoch and stale restart
messages. A cause bit is set by its event in any cycle and stays set until software writes
one to it.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - A fault took a link out of service (a software removal does not count)
   * - 1
     - A link entered service, after reset, a fault or a software removal
   * - 2
     - Host receive dropped a packet, for any reason, or admission refused a lossless
       packet for its headroom
   * - 3
     - Reorder dropped a late cell or reassembly dropped a packet
   * - 4
     - A link saw a CRC or header check failure
   * - 5
     - A link dropped a cell for another adapter or of an unknown type
   * - 6
     - A received control message was dropped for lack of buffer
   * - 7
     - A stale or duplicate grant or flow-status total arrived
   * - 8
     - A grant was clamped at the balance limit
   * - 9
     - A restart message with a new number arrived
   * - 10
     - An active adapter became flushed
   * - 11
     - Permits are refused, raised in every cycle in which ``MCP_STATUS`` [1] is set
   * - 12
     - A peer reset ended at ``RESTART_LIMIT`` with a unit late

Software sequences
------------------

Bring-up
~~~~~~~~

After initialization, write ``ADAPTER``, ``CELL_CONFIG``, ``ACTIVE_ADAPTERS``, the port
map, the scheduler and threshold registers and ``LOSSLESS``. Then write ``LINK_ENABLE``
with the links and planes in use, and last ``BREAKOUT`` with ``LANE_ENABLE``. A link
carries cells once it has block lock and has received a reachability cell from its
plane.

To use the restart handshake, write ``ADAPTER`` with a restart number one above the one
used before the reset (software must keep it across resets), then write ``RESTART_CONFIG``
with the enable set after ``LINK_ENABLE``. Traffic to each adapter starts once it is open,
which you can poll in ``RESTART_PEER_STATE`` [11].

Taking a lane group out and back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stop the packet processor from sending on the group's ports, then clear their first
lanes in ``LANE_ENABLE``. From then on the ports start no packet, and the packets toward
them are dropped as given under Host transmit, so traffic toward the group from other
adapters need not stop. Wait until the packet processor has ended the packets it had
started on those ports (their receive counts under Host statistics then stop moving) and
until the group's bits of ``EGR_LANE_BUSY`` read zero. Write the new split bits for that
group only, leaving the other bits of ``BREAKOUT`` unchanged, then set the new ports'
first lanes in ``LANE_ENABLE``. Other lane groups carry traffic throughout.

Packets toward the group that are still in the fabric are dropped while the first lanes
are clear. Once the new first lanes are set, a packet toward a new first lane is sent on
that port and a packet toward another lane of the group is dropped. If no packet of the
old ports may reach a new port, stop the traffic toward the group at its sources, and
keep the first lanes clear until ``ERO_SKEW`` plus the credit round trip have passed since
the sources sent their last packet toward the group and ``EGR_LANE_BUSY`` reads zero for
the group.

Taking a link or plane out and back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Removal is hitless in both directions. Clear the link's bit, or the plane's bit, in
``LINK_ENABLE``. The link leaves the usable mask two cycles after the write, so the
sprayer and the control lanes hand it nothing more, while the cells and messages already
in its transmit buffer still leave in order. The plane's ``xoff`` is honored throughout,
so draining can take as long as the plane holds the link. Poll ``LINK_STATUS`` until the
link's drained bit is set, for a plane until both its links are drained. Only then is
the link out of service. Reception is not affected, because ``LINK_ENABLE`` governs the
transmit side only.

To return the link, set the bit again. The link goes back into service once it has block
lock, its reachability is fresh and ``HLT_RETURN_HOLD`` cycles without a HEC or CRC error
have passed since its drain ended. A link that kept its lock while it was out therefore
returns at once if it has been out for at least the hold. Poll ``LINK_STATUS`` for the
in-service bit. If you set the bit again before the drain ends, the link stays in
service.

A software removal is not a fault. It does not count in ``LNK_DOWN`` and raises no link
down interrupt, and nothing is flushed. A fault during the drain (loss of lock, error
rate or reachability timeout) takes the link out at once like any fault, discards what
is left and counts in ``LNK_DOWN`` and ``LNK_FLUSHED``.

A link that loses block lock is taken out by the hardware without software action and
returns by itself after lock, a fresh reachability cell and ``HLT_RETURN_HOLD`` cycles
without a HEC or CRC error.

.. list-table:: Link status bits
   :header-rows: 1

   * - In service
     - Drained
     - Meaning
   * - 1
     - 0
     - The link is enabled, up and usable by the sprayer
   * - 0
     - 0
     - The link is disabled and draining, or out after a fault with cells still being
       discarded
   * - 0
     - 1
     - The link holds no cell and the sprayer does not choose it

Moving a port-map entry
~~~~~~~~~~~~~~~~~~~~~~~

Stop the packet processor from sending packets for the global port, in every class, and
wait until they have left this adapter. Then wait until the port's VOQs have given up the
credit left on them, normally the aging time of ``VCA_TIMERS`` (which must not be 0) plus
4,200 cycles and a credit round trip, so that the old destination closes their flows and
grants nothing more. Write the new entry, and let traffic for the port start again.

The totals of a VOQ count from the last restart with its destination adapter, and those of
a flow from the last restart with its source (see Restart handshake), or from reset. A move
keeps them within 2^23 of each other without further action when the new adapter and lane
have received nothing of the class from this adapter since that restart, which leaves the
flow at zero, and no total of the VOQ has reached 2^23 since its own restart (8 MiB for the
byte totals). Neither can be read through APB. Where you cannot bound them, restart the
totals before traffic for the port starts again: clear ``RESTART_CONFIG`` [0], write
``ADAPTER`` with a new restart number, set the enable again and wait until the old and the
new destination adapters are open (``RESTART_PEER_STATE`` [11]). Every peer then starts its
totals with this adapter from zero, and the cells of this adapter in flight at that time
are lost. With the restart handshake off, only a reset of the device restarts the totals.
