Credit and reorder protocol
===========================

Unicast traffic from a source adapter to a destination adapter is governed by
credits that the destination grants, by a reservation in the destination's
cell buffer that covers every cell the source may send, and by a reorder
context per source that restores sequence order across the planes. This
chapter gives the rules exactly as the VOQ credit accounting, the credit
scheduler and the reorder unit implement them. The field layout of each
message is in the interface specification. This chapter says what the fields
mean and what each side does with them.

Throughout, a VOQ is the queue of one source adapter for one global destination
port and class, and a flow is the matching entry at the destination adapter
(local port, class and source). Every rule below is per VOQ and flow unless it
says otherwise.

Running totals
--------------

Flow status and grant messages carry running totals modulo 2^24 rather than
increments, so a duplicate, reordered or lost message never corrupts the state
at the receiver. A duplicate or an older message changes nothing, and the next
message repairs a lost one.

Total ``a`` is ahead of total ``b`` when ``(a - b) mod 2^24`` lies between 1
and 2^23 - 1. This is the ``total_ahead`` function of the package. A receiver
keeps, for each field, the value that is ahead, so each field only moves
forward. Every pair of totals that the rules compare must stay within 2^23 of
each other. A VOQ holds at most the 4 MiB ingress buffer (2^22 bytes), so this
holds for every field and for every sum used below while the VOQ keeps its
destination. A VOQ whose port-map entry moves carries its totals to another
flow, and the interface specification (Port map) gives the rule for that case.

The totals restart at zero only through the restart handshake.

Source side
-----------

Totals kept per VOQ
~~~~~~~~~~~~~~~~~~~

The credit accounting keeps these totals per VOQ. Each is written by one side
of the split tables.

==================  ==============================================================
Total               Meaning
==================  ==============================================================
queued bytes        payload bytes of every packet appended to the VOQ
queued cells        cells of every packet appended to the VOQ
dequeued bytes      payload bytes of every packet whose first cell the dispatcher
                    has taken
dequeued cells      cells of the same packets
sent bytes          payload bytes of every packet whose last cell has been
                    dispatched
aged bytes          credit given up by aging, plus credit lost to the clamp
granted bytes       the granted total of the newest grant message
granted cells       the echoed queued-cells total of the newest grant message
==================  ==============================================================

The balance of a VOQ is granted bytes minus dequeued bytes minus aged bytes.
A whole packet is charged when its first cell is dispatched. The sent total,
which is what flow status reports, only includes a packet once its last cell
has left. The split is deliberate. A destination that sees a sent total must
be able to wait for every cell of it, and cells that the dispatcher has not
yet taken must not be counted as in flight.

Eligibility
~~~~~~~~~~~

A VOQ may start its head packet when all of these hold:

* the balance is positive;
* the head packet's cells are covered by the granted cells total, that is,
  dequeued cells plus the head packet's cells is not ahead of granted cells.

The packet is then sent whole and back to back, even if the balance goes
negative. A higher class takes over at the end of the current service, which
holds at most ``ING_SCHED`` burst packets. The balance therefore stays above minus one
maximum packet. The second condition lets the source spend credit only on
packets the destination had seen reported when it issued the grant, which is
what allows the destination to cap a flow's reservation at the reported cells.

An echo is always the queued-cells total of some flow status, and queued totals
grow by whole packets, so an echo ends on a packet boundary. The second
condition therefore holds exactly when granted cells is ahead of dequeued
cells, and the source needs no per-packet cell count to test it.

Aging and clamp
~~~~~~~~~~~~~~~

A VOQ that is empty, has no packet in progress and has a positive balance for
the aging time gives the balance up. The aged total grows by the balance and
the balance becomes zero. When a grant raises the balance above the balance
limit (at least one maximum packet plus one credit), the excess is added to
the aged total at once and counted as clamped credit. Both events send flow
status.

Flow-status triggers
~~~~~~~~~~~~~~~~~~~~

The VOQ is needy while queued bytes plus aged bytes is ahead of granted bytes.
It waits for an echo while its balance is positive and its head packet is not
covered by granted cells. Flow status carries one snapshot of queued bytes,
queued cells, sent bytes and aged bytes. Where the tables are read in
different cycles, sent bytes and queued totals must be read no earlier than
aged bytes. A VOQ sends flow status on each of these events:

=========================  ==================================================
Event                      Condition
=========================  ==================================================
need appears               an append makes the VOQ needy
need grows                 an append while needy raises queued bytes by the
                           status step or more since the last flow status
append under credit        an append while the balance is positive
aged or clamped            aging or the clamp raises the aged total
credit used                the last cell of a packet leaves with the balance
                           at zero or below
echo wait                  a grant message, or the end of a service, leaves
                           the VOQ waiting for an echo
refresh                    a walker visit at least the refresh time after the
                           last flow status, while the VOQ is needy or waits
                           for an echo
poll answer                a grant message that advances neither granted total
                           arrives while the balance is at zero or below and
                           no packet is in progress
=========================  ==================================================

Grant messages at the source
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A grant message carries the granted bytes total and the queued-cells total that
the destination had seen when it issued the message (the echo). The source
takes each total that is ahead of its own. A grant message that advances
neither total is a duplicate, a stale message or a poll. It is counted and
changes no state, and it is answered with flow status under the poll-answer
rule above.

Peer reset and unreachable flush at the source
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A peer reset restarts the totals of every VOQ toward that peer. Queued bytes and
queued cells start again from the packets not yet sent, including a packet in
progress. Sent, aged and granted totals and the echo start again from zero, and
the balance is cleared. The flow status that follows shows the destination the
queued packets as if they had just been appended. A service in flight at the
reset keeps the budget it was given, so the balance can end below minus one
maximum packet by what that service still starts. Those packets are part of the
new queued totals, so the destination grants them.

A VOQ whose destination adapter is flushed (unreachable for longer than the
hold-down) is served with an unlimited budget, whatever its credit, and the
buffer manager drops its packets whole instead of sending them. A dropped packet
counts as sent, and its bytes are charged to the balance as if it had been
dispatched, so the balance falls below zero by the dropped bytes that no grant
covered. The totals do not restart, because the destination keeps its state for
the flow. Once the destination is reachable again, flow status shows it the
dropped bytes as sent and the uncovered part as need. The destination grants the
need and writes off the sent bytes that never arrive, so the flow closes, and the
VOQ starts new packets once grants have paid for the dropped ones. A packet whose
first cell had left before the flush is sent whole.

Destination side
----------------

Flow table
~~~~~~~~~~

The credit scheduler keeps these fields per flow.

==================  ==============================================================
Field               Meaning
==================  ==============================================================
queued bytes        newest reported total
queued cells        newest reported total
sent bytes          newest reported total
aged bytes          newest reported total
granted bytes       total granted so far
echo cells          queued cells sent in the newest grant message
arrived bytes       payload bytes of cells accepted by reorder
arrived cells       cells accepted by reorder
written-off bytes   bytes given up as lost by the write-off
open                the flow holds a reservation
credit slots        slots still allowed by the credit of this opening
granted in opening  bytes granted in this opening, for the quota
write-off mark      the sent total and the time at which a shortfall was seen
==================  ==============================================================

Duplicate and late cells that reorder drops do not count as arrived.

Flow status at the destination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The destination takes each of the four totals that is ahead of the stored one
and keeps the rest. An older or repeated flow status therefore changes
nothing and is counted as stale. After applying a flow status, the
destination answers it with a grant message carrying its current totals when
sent bytes plus aged bytes is behind granted bytes, because the source may be
missing a grant. If the flow is open and queued cells is ahead of echo cells,
the echo is first raised to queued cells under the reservation rule below.

Active flows and grants
~~~~~~~~~~~~~~~~~~~~~~~

A flow is active while reported queued bytes plus reported aged bytes is ahead
of granted bytes. Adding the aged total means that credit the source aged or
clamped is granted again, so a packet that arrives after its credit aged is
never stranded.

The scheduler chooses among active flows. A grant adds one credit to granted
bytes, sets echo cells to reported queued cells, and is sent as a grant
message. A closed flow that receives a grant opens. An open flow that has
been granted ``ECS_FLOW_QUOTA`` bytes or more in this opening gets no further
grant while another flow waits, until it closes.

Reservation
~~~~~~~~~~~

Every open flow holds a reservation in slots. Write ``M`` for the slots of one
maximum packet (the packet limit divided by the cell size, rounded up) and
``K`` for the credit size divided by 64, the smallest packet. A packet of ``b``
bytes never takes more than ``b / 64`` slots, so one credit can never bring
more than ``K`` cells.

* When a flow opens, its credit slots are set to ``M``.
* Each grant adds ``K`` to its credit slots.
* Each accepted cell takes one slot from its credit slots and moves it into
  the buffer occupancy.
* The reservation of the flow is the smaller of its credit slots and echo
  cells minus arrived cells.

Credit slots saturate at the largest value of their field, which must exceed
the buffer size. A saturated value means unlimited. It no longer counts down,
and the echo term alone sets the reservation until the flow closes. A value
that saturated and then counted down would understate the bound after a later
raise of the echo.

Both terms bound the cells that may still arrive. The first counts the whole
packet that the last positive balance may start, plus ``K`` cells per credit.
The second holds because a source only sends cells that an echo covered.

A grant, or a raise of the echo, may only be issued if buffer occupancy plus
the sum of all reservations, after the change, stays within the buffer. While
lossless multicast permits are enabled, their slots are taken off the buffer for this
check. The throttling thresholds are applied on top of this bound. Accepting a cell never
changes occupancy plus reservations.

Closing a flow and write-off
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An open flow closes, and its reservation is released, when both hold:

* reported sent bytes plus reported aged bytes is not behind granted bytes,
  so the source holds no unused credit and has no packet in progress.
* arrived bytes plus written-off bytes is not behind reported sent bytes, so
  nothing that was sent is still on its way.

A flow whose source has spent its credit is therefore kept open, with its
reservation, until its last packet has arrived or been written off.

The write-off stops a lost cell from holding a flow open. When the walker
visits an open flow whose reported sent total is ahead of arrived plus
written-off bytes, and the flow has no write-off mark, it records the reported
sent total and the time. At a later visit at least the write-off time after
the mark, it raises written-off bytes so that arrived plus written-off bytes
reaches the recorded total (if it is not there already) and clears the mark.
Bytes reported after the mark are not written off. The write-off time is the
skew timeout (``ERO_SKEW``) and stops counting whenever the reorder timers stop.
A walker sweep over the flow table starts at most once per refresh period
(``VCA_TIMERS``).
The write-off releases no slots by itself. It lets the flow close, and the
close releases the whole reservation.

Grant messages from the destination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  ===================================================
Cause                  Content
=====================  ===================================================
grant                  new granted bytes and echo cells
flow-status answer     current totals, after raising the echo if allowed
poll                   current totals, sent by the walker at the refresh
                       time for an open flow whose reported sent plus aged
                       bytes is behind granted bytes
=====================  ===================================================

The poll recovers a lost final flow status. The source answers it only once
its credit is spent, so a poll never starts an exchange that repeats at
message rate.

Restart
-------

Each adapter has a restart number of eight bits that software advances by one at every
reset. Data cells and control cells between two adapters carry the pair's epoch, made
of the sender's restart number and the receiver's restart number as the sender holds it.
A receiver drops a data cell, or a message other than a restart message, whose epoch does
not match its own view of the pair, and counts it. It does so before reorder or credit
accounting see the cell or message, so nothing of an earlier epoch is ever late, stale or
counted as arrived. The field layout and the link-level order of checks are in the
interface specification.

Per-peer state
~~~~~~~~~~~~~~

Each adapter keeps these fields for every adapter of the fabric, itself included. All of
them are cleared by reset.

==================  ==============================================================
Field               Meaning
==================  ==============================================================
recorded number     the restart number last taken from the peer
recorded            a number has been recorded
complete            the handshake with the peer is complete
reset pending       a peer reset for the peer is waiting or in progress
==================  ==============================================================

The peer is open while it is complete and has no peer reset pending. An adapter sends data
cells and grants only to an open peer, and a multicast cell only while every active member
of its group is open, the adapter itself included. Otherwise a multicast cell sent to the
adapter itself during its own handshake would be stored in its own reorder window and
freed by the reset of its own contexts that follows. A cell from the peer matches when a
number is recorded, the cell's sender number equals it, and, for a unicast cell or a
control cell, the cell's receiver number equals the adapter's own number. A multicast cell
is sent to many receivers at once, so it carries zero as the receiver number and only its
sender number is checked.

Restart messages
~~~~~~~~~~~~~~~~

A restart message carries the sender's number, the number that the sender holds for the
receiver with a valid bit, and an answer flag. Restart messages are taken whatever the
epoch of the cell that carries them. Number ``n`` is new for a peer when no number is
recorded, or when ``(n - recorded) mod 256`` lies between 1 and 128. It is stale when that
difference lies between 129 and 255. A number exactly half the range away counts as new,
so that a card reset many times cannot stall the handshake. A receiver treats a restart
message as follows:

* A stale message is dropped and counted. It is not answered and changes nothing.
* A new number resets all state for that peer: the sequence counter toward it, the totals
  of the VOQs toward it, its flows from it with their reservations, and its reorder
  contexts and partial packets from it. A VOQ keeps its packets and restarts its totals
  as if they had just been appended. The receiver records the number, marks the peer
  incomplete and starts a peer reset, and it counts the message and raises an interrupt.
* After the two steps above, a message that is not stale and whose held number is valid
  and equal to the receiver's own number completes the handshake with the peer.
* Every message that is not stale and not an answer is answered with a restart message
  that is one.

An adapter sends a restart message that is not an answer to every active peer whose
handshake is incomplete at each refresh time. It sends no restart message to a peer while
the peer reset for it is pending. Its answers and refreshes for that peer wait until the
reset has finished. The answer to a new number therefore leaves only when the state for
the peer has been reset, so the peer cannot complete, and send cells of the new epoch,
before the receiver is ready for them.

Peer reset
~~~~~~~~~~

The handshake unit resets one peer at a time. It asks the four units that hold state per
peer (credit accounting, dispatcher, credit scheduler and reorder) together and waits until
each has reported that it is done before it takes the next peer. A new number from a peer
whose reset is already in progress starts another reset of that peer when the present one
ends, because state of the new epoch may already have been built during the first.

A peer reset has a time limit (``RESTART_LIMIT`` in the interface specification). A unit
that has not finished by then is left behind and raises an error, and the handshake goes
on without it, so one stuck unit cannot hold the resets of every later peer. The state
that such a unit holds for the peer is not reset, so the rules above no longer hold for
that peer. The limit is far above the longest reset of a working unit.

Reorder contexts from the peer restart unsynchronized. Because cells of an earlier epoch
are dropped before reorder, the cell that rebases a context comes from the new epoch.

With the handshake disabled, every peer counts as open, epochs are neither sent nor
checked and restart messages are not handled. This is how the adapter runs after reset
until software enables the handshake.

Lossless multicast permits
--------------------------

A multicast packet of a lossless class leaves its source before any backpressure can
return, so the egress cannot reserve room for it by credit. A source therefore starts a
lossless multicast packet only while it holds a permit, and every egress keeps room for
one maximum packet per permit in the fabric, apart from the unicast reservation. A
permit returns when every member of the packet's group has completed the packet or
dropped it as lost, or at the latest when a lease ends, so no lost message or packet keeps
it from the pool for good. The buffer then always has room to complete every lossless multicast
packet in flight, and multicast never takes room that unicast has reserved.

The permits of a class are kept in one pool at a home adapter. A fixed share per source
cannot fit: with 128 adapters and 128-byte cells, 127 sources holding one permit each for
a 9,216-byte packet (72 slots) would need 9,144 slots at every egress, more than the
8,192 of the buffer. With a pool of ``T`` permits per lossless class, every egress holds
``T x L x M`` slots, where ``L`` is the number of classes set in ``LOSSLESS`` and ``M``
the slots of one maximum packet (the packet limit divided by the cell size, rounded up).
At the reset pool of four, with eight lossless classes and 128-byte cells, that is 2,304
slots. While permits are enabled the credit scheduler takes these slots off both the
buffer size and the stop threshold before it checks the room for an opening or a grant.

Permit messages
~~~~~~~~~~~~~~~

================  ==============  ================  ===================================
Message           Sent by         To                Carries
================  ==============  ================  ===================================
``ASK`` (5)       source          home              class
``GIVE`` (6)      home            source            class, permit number and generation
``MC_DONE`` (7)   member egress   packet's source   class and packet number
``FREE`` (8)      source          home              class, permit number and generation
================  ==============  ================  ===================================

The packet number is the sequence number of the packet's first cell. The permits of a class
are numbered 0 to ``T`` - 1 at the home. The generation of a permit is zero after reset and
while the adapter is not the home, and every give advances it by one, modulo 16, before the
``GIVE`` is sent. A ``FREE`` names the permit it returns, so the home can tell a late or repeated
``FREE`` from a current one. Permit messages travel in control cells like grants and flow
status, and a message between an adapter and itself never leaves the adapter but is
handled exactly as one from a peer.

Permit times
~~~~~~~~~~~~

Permits recover from lost messages, lost packets and resets through four times, set in
ticks of 256 cycles in ``MCP_SOURCE_TIMES`` and ``MCP_HOME_LEASE``. One tick counter serves
every time. A time of ``n`` ticks that starts in cycle ``t`` ends at the (``n`` + 1)-th
tick after ``t``, which is between ``t`` + 256n + 1 and ``t`` + 256(n + 1). A time of zero
never ends, which turns its rule off.

======  ==================  ============================================================
Time    Name                Runs
======  ==================  ============================================================
``U``   unbound hold        at the source, from the arrival of a ``GIVE``
``S``   send limit          at the source, from the end of ``U`` while a packet of the
                            class has been started on the permit and its last cell has
                            not left
``E``   lease               at the source, from the cycle in which the last cell of the
                            permit's packet leaves the dispatcher, sent or dropped
``H``   home lease          at the home, from the give of a permit
======  ==================  ============================================================

The hardware does not check the times against the fabric. For the rules below to hold you
must set them as follows, where ``B`` is the longest time from the last cell of a packet
leaving its source to every member having completed or dropped the packet. ``B`` is the
worst latency of the fabric including plane skew, plus ``ERO_SKEW``, plus ``ERO_REASSEMBLY``
and the 9,280 cycles of the reassembly check, plus the time for which the reorder timers
of a member can stop meanwhile.

* ``E`` covers ``B``.
* ``H`` is at least ``U`` + ``S`` + ``E`` + 8 plus twice the worst latency of a permit
  message, in ticks. That latency includes the ``DSP_HOLD_DOWN`` for which the dispatcher
  of the sender can hold the message.
* ``DSP_FLUSH_HOLD`` is zero or covers ``B``.

Home
~~~~

The home is the adapter whose ID equals the home field of ``MC_PERMIT``. For each lossless
class it keeps its ``T`` permits, each either free or out to one source with its generation
and its home lease, and the set of sources that have asked. The free count is the number of
free permits, which is ``T`` while permits are disabled or the adapter is not the home, and
you can read it in ``MCP_FREE``.

While a class has a free permit and the set is not empty, the home gives the lowest-numbered
free permit to a source of the set and removes the source from the set. It serves the set in
round-robin order of adapter IDs, starting after the source it gave to last, and passes
over a source that its unreachable flush holds. Such a source keeps its place in the set
and is served once the flush ends. The give advances the permit's generation, records the
source and starts the home lease. An ask from a source already in the set changes nothing.

A ``FREE`` whose sender holds the named permit with the named generation makes the permit
free. When the home lease of a permit that is out ends, the home takes the permit back,
makes it free and counts it in ``MCP_TAKEN_BACK``.

After reset, the home gives no permit until ``H`` has ended, counted from the end of reset
with ``H`` as it stands at each tick, so that every permit it gave before the reset has
expired at its source. ``MCP_STATUS`` [2] is set while this reset wait lasts. If every
adapter of the fabric was reset since the home last gave a permit, as at the bring-up of
the whole fabric, no permit can be out. You can then set ``MC_PERMIT`` [20] and the home
gives at once.

Source
~~~~~~

For each lossless class a source holds at most ``PERMITS_PER_SOURCE`` (2) permits, each
unbound, bound to a packet, or waiting to leave in a ``FREE``. It has at most one ask
outstanding. It asks when the dispatcher has a lossless multicast packet of the class
waiting, it holds no unbound permit, it holds fewer than two permits in all and no ask is
outstanding. A ``GIVE`` ends the ask, adds an unbound permit with the number and generation
that it carries, and starts the unbound hold.

The dispatcher starts a lossless multicast packet only while the source holds an unbound
permit of its class whose unbound hold has not ended, and serves one packet per service. At
the packet's first cell the permit is bound to the packet number and to its members, which
are the adapters set both in the group's adapter set and in ``ACTIVE_ADAPTERS`` (the source
itself included when it is set there). Each ``MC_DONE`` of that class and packet number
from a member that has not yet reported clears that member.

The source returns a permit with ``FREE`` in each of these cases:

* The last cell of its packet has left and every member has been cleared.
* The lease ends. The permit counts in ``MCP_EXPIRED``.
* The unbound hold ends while no packet has been started on the permit. The permit counts
  in ``MCP_EXPIRED``.
* The packet binds with no members, because its first cell was dropped.

When the unbound hold ends while a packet of the class has been started on the permit and
its last cell has not left, the send limit starts. If it ends before the last cell leaves,
the dispatcher drops every cell of that packet that has not left, from the cell in its
output stage on, and ``MCP_CUTS`` counts the packet. Members drop what they received of it
as a packet with missing cells. A packet whose first cell is dropped this way binds with no
members. The unbound hold and the send limit together bound the time from the ``GIVE`` to
the last cell, whatever stalls the packet (multicast backpressure, link flow control, a
higher class), and only a packet stalled for longer than the send limit is lost.

An ask is sent again when it has been outstanding over a whole period of a free-running
65,536-cycle timer, which is 65,536 to 131,071 cycles after it was sent, and again at the
end of every later period. The home keeps a source in its set once, so a repeated ask adds
a give only when the first one has already been answered, and the source returns that
extra permit as described below. The repeat repairs a lost ask, a lost ``GIVE`` whose
permit the home takes back later, and an ask that reached the home before permits were
enabled there or before its reset.

Egress
~~~~~~

Reassembly reports every lossless multicast packet that it completes or drops, and the
egress sends ``MC_DONE`` to the packet's source. The reports wait in a queue that holds
one report for every permit that can exist, so reassembly never waits for it. The egress
does not know whether the source still holds the permit. A report for a permit that its
source has already returned is counted at the source in ``MCP_UNMATCHED`` and has no other
effect.

Peer reset and unreachable flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A peer reset of adapter ``P`` (see Restart) releases what ``P`` holds and owes:

* At the home, ``P`` leaves the ask set of every class, and the home lease of every permit
  out to ``P`` is shortened so that it ends no later than ``E`` after the peer reset.
* At a source, ``P`` is cleared as a member of every bound permit.
* At a source whose home is ``P``, an outstanding ask is sent again at once, because the
  home has lost its ask set.

While the unreachable flush holds adapter ``P``, every source clears ``P`` as a member of
its bound permits, and the home gives nothing to ``P`` as described above. The permits that
``P`` holds come back to the home through their home lease, which a flush does not shorten.

Why no permit is used twice
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every egress holds room for ``T`` packets of each lossless class. This room is never
overrun if, at every moment, each permit number of a class has at most one packet that is
still incomplete at some member, where a packet counts from its first cell leaving the
source until every member has completed or dropped it and no cell of it remains in the
fabric.

A packet started on a permit leaves its last cell within ``U`` + ``S`` + 2 ticks of the
``GIVE`` arriving at the source, because of the send limit, and is finished at every member
``B`` later, which ``E`` covers. The ``GIVE`` arrives within one permit message latency of
the give. The permit comes back to the home in one of two ways:

* A ``FREE`` of the current generation. The source sends it only once every member has
  reported the packet after its last cell left, once the lease that covers ``B`` has
  ended, or for a permit on which no cell left. In each case the packet is finished.
* The end of the home lease. ``H`` is larger than ``U`` + ``S`` + ``E`` + 2 ticks plus the
  message latency, so the packet of that give is finished by then.

A ``FREE`` of an earlier generation, a repeated ``FREE`` and a ``FREE`` that arrives after
the take-back do not match, so they cannot free a later give of the same permit. A ``FREE``
is sent at the latest ``U`` + ``S`` + ``E`` + 3 ticks after the ``GIVE`` arrived and
arrives within one more message latency, which ``H`` covers, so no ``FREE`` of a give before
a reset reaches the home after its reset wait.

A peer reset of ``P`` follows the reset of ``P``, which stopped every packet of ``P``, so
each of them is finished ``B`` after the peer reset, and the shortened home lease covers
that. A member ``P`` that was reset holds no cell of an earlier packet, because the cells
that reach it during its reset and initialization are discarded, and initialization takes
longer than the worst latency of the fabric. A member that the flush holds has had no
usable link from the source for ``DSP_FLUSH_HOLD``, so the last cell toward it left at least
that long ago, and that time covers ``B``.

Messages with no effect
~~~~~~~~~~~~~~~~~~~~~~~

Each of the following is counted in ``MCP_UNMATCHED`` and changes nothing else:

- an ``ASK`` or ``FREE`` at an adapter that is not the home, or for a class that is not
  lossless;
- a ``FREE`` whose permit is free, out to another source or out with another generation,
  or whose number is ``T`` or above;
- an ``MC_DONE`` for which no bound permit of its class has that packet number and its
  sender as a member not yet cleared;
- a ``GIVE`` that arrives with no ask outstanding, or that would give the source a third
  permit, which the source also returns at once with a ``FREE`` of the same number and
  generation.
- a ``GIVE`` of a number and generation that the source already holds, which the source
  takes for a duplicate and does not return.

While permits are disabled, a received permit message is discarded as a message of a type
that is not handled.

Configuration and limits
~~~~~~~~~~~~~~~~~~~~~~~~

Every adapter must hold the same ``MC_PERMIT``, ``MCP_SOURCE_TIMES`` and ``MCP_HOME_LEASE``,
and ``MC_PERMIT`` may change only while no lossless multicast is in flight. Enable the home
first and then the others. Disabling permits clears every pool, ask and permit of the
adapter, but not the reset wait.

The pool fits when ``T x L x M`` is at most half the egress buffer (4,096 slots). While
``MC_PERMIT`` [0] is set with a pool that does not fit, permits stay off on the adapter,
exactly as if [0] were clear, ``MCP_STATUS`` [1] is set and ``IRQ_STATUS`` [11] is raised.
Lossless multicast then needs no permit at that adapter, so you must fix the setting on
every adapter before you send lossless multicast.

A source can have two packets of a class in flight, so its lossless multicast rate per
class is two maximum packets per round trip of a permit (send, reassembly, ``MC_DONE`` and
the next ``GIVE``). A lost ``GIVE`` or ``FREE`` keeps its permit away from the pool for up to
the home lease, and a lost ``MC_DONE`` keeps its permit bound for up to the lease.

Reorder release
---------------

Context state
~~~~~~~~~~~~~

A reorder context holds a synchronized flag, the release point (the next
sequence number that may leave), a window of ``W`` entries indexed by sequence
number modulo ``W``, a valid bit and an arrival stamp per entry, and an
overrun target. Cells below the release point have left or been skipped.
Waiting cells lie in the window, between the release point and the release
point plus ``W - 1``.

Arriving cells
~~~~~~~~~~~~~~

For an arriving cell with sequence number ``s`` on a synchronized context, let
``d = (s - release point) mod 2^16``.

===================  ========================================================
Case                 Action
===================  ========================================================
``d < W``            store the cell, or drop it as a duplicate if the entry
                     is valid
``W <= d < 2^15``    window overrun, handled as below
``d >= 2^15``        late, drop and count
===================  ========================================================

An unsynchronized context rebases on its next cell. The release point becomes
``s - (W - 1)``, the context becomes synchronized and the cell is stored in the
last entry of the window. The cell then waits the skew timeout like any cell
behind a gap, so a lower-numbered cell of the same source still in a slower
plane is stored and released first.

On a window overrun the overrun target becomes ``s - (W - 1)`` and the event is
counted. If no cell waits below the target, the release point moves to the
target at once and the cell is stored in the same cycle. Otherwise the cell
is held at the input of the arrival stage, which stalls, until every waiting
cell below the target has been released. The release point then moves to the
target and the held cell is stored. Right after a rebase every new cell
overruns the window in this way, and the window slides up with it at no cost.
The window must therefore hold more cells than one source can send within
the largest skew, or a slide passes a cell that is still on its way.

Release
~~~~~~~

The lowest waiting cell leaves when one of these holds:

* its sequence number equals the release point;
* it has waited the skew timeout since its own arrival;
* it lies below the overrun target.

The release point then becomes its sequence number plus one, and the numbers
it skipped are counted. At most one cell leaves a context per cycle. When no
cell waits below the overrun target, the release point moves to the target.
Numbers that the release point passes at a rebase or a window overrun count as
skipped too. The ``W - 1`` numbers below the cell that rebases a context are
therefore counted as skipped, whatever overruns follow, except those whose
cells arrive before the release point passes them.

The release stage must find the lowest waiting cell of the window in the cycle
in which it releases it, for example from a two-level occupancy bitmap. If the
search is spread over more cycles, a candidate must be given up whenever a
cell with a lower sequence number is stored before the candidate leaves.

Timers
~~~~~~

The arrival stamp is taken from a clock that stops while egress admission
stalls or link flow control toward any plane is asserted. A cell has waited
the skew timeout when that clock has advanced by the skew timeout since its
stamp. The window overrun stall is an admission stall, so the clock also stops
in every cycle that begins with a cell held at the input, including the cycle
that stores it. Releases below the overrun target do not need the clock, so
the stall always ends.

The skew timeout must be greater than the largest skew between two cells of
one source, counted on the same clock. With a timeout equal to the skew, a
cell that arrives in the cycle in which its successor's timeout expires is
released after its successor's release and is dropped as late.

Order of operations in a cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Within one cycle, on one context:

1. The release stage looks at the window as it stood at the end of the previous
   cycle and releases at most one cell under the release rule.
2. The arrival stage stores a held overrun cell once nothing waits below its
   target. Otherwise it classifies the arriving cell against the release point
   as updated by step 1. This is a bypass, because a cell skipped in step 1
   must be seen as late in step 2.
3. The timer clock advances unless it is stopped.

A cell stored in a cycle cannot leave before the next cycle.

Decisions
---------

The rules above settle these points, which the architecture left open or
which the models showed to be necessary.

* The sent total in flow status counts a packet only once its last cell has
  been dispatched, while the balance is charged at the first cell. Reporting
  the packet earlier lets the write-off give up cells that the dispatcher has
  not yet sent.
* A flow is active while queued plus aged bytes is ahead of granted bytes, and
  the clamp adds its excess to the aged total. Credit that aged or was clamped
  is granted again when it is needed.
* A flow closes only when its source holds no unused credit and everything
  reported sent has arrived or been written off. The write-off covers only the
  sent total recorded at the mark.
* A grant message echoes the queued-cells total that the destination had seen,
  and the source spends credit only on packets inside the echo. This makes the
  cap of a reservation at reported cells sound. It uses the second total of the
  grant message, which carries no other information.
* The destination polls an open flow whose source still holds credit, and the
  source answers a poll only when its credit is spent. This replaces a
  refresh that the source would need to repeat until the flow closes, which
  the source cannot observe.
* Credit slots are counted per opening, with ``K`` slots per credit based on
  the 64-byte smallest packet, because the bytes of a credit can be spent on
  packets of any size.
* The restart becomes a handshake with an epoch in every cell and message
  between two adapters. The two restart numbers take the sixteen reserved bits of
  the cell header. A control cell carries the messages of one pair, so its header
  epoch covers every message in it, and the message fields stay free.
* Reorder classifies an arrival against the release point after the release of
  the same cycle, and a window overrun moves the window at once when nothing
  waits below the target.
* The skew timeout must be strictly greater than the largest skew, and the
  overrun stall stops the timers like any other admission stall.
* One point is still open. A window of 1,024 entries covers the 800 cycles of
  a 1.5 us skew at one cell per cycle from one source, which leaves about 220
  cycles for timer stops. The egress must bound how long its timers stop, for
  example by admitting from a link above its XOFF level ahead of the others,
  or a long stop loses a cell as in case 11.

Model checking
--------------

Three Murphi models in ``dv/model`` check the rules above. ``make model`` runs
``dv/model/run.sh``, which translates each model with rumur, compiles it with
``gcc -O2 -mcx16`` and runs it with a limit of five minutes per run. Each
variant run at the end of the script turns one rule back into an earlier,
faulty form, or breaks one sizing condition, and must make the model fail.
This shows that each check can fail.

Message model
~~~~~~~~~~~~~

``bvx_credit.m`` holds the credit accounting and dispatcher of a source
adapter and the credit scheduler, reservation, reorder, reassembly and output
queue of a destination adapter. Three planes carry data cells, flow status and
grant messages. Each plane holds a few messages and delivers them in any
order, and within a fault budget it loses or duplicates any of them. A cell or
message that the receiving state does not allow is an assertion failure. Sizes
are given in units that stand for 64 bytes.

======================  =======================================================
Parameter               Value in the model
======================  =======================================================
packets                 1 unit (one cell) and 3 units (a full cell and a short
                        last cell)
cell size               2 units
credit                  2 units, so ``K`` is 2 slots
maximum packet          3 units, so ``M`` is 2 slots
balance limit           5 units
egress buffer           4 slots
totals                  modulo 16, compared over half of that, starting at 12
                        so that they wrap
sequence numbers        modulo 8, starting at 5
planes                  2 cells, 2 flow-status and 2 grant messages in flight
traffic                 2 packets of one VOQ
faults                  1 loss or duplication, 2 in the safety run
======================  =======================================================

The model checks these properties:

* every accepted cell finds its flow open with a reservation of at least one
  slot;
* buffer occupancy plus all reservations never exceeds the buffer;
* the source balance stays above minus one maximum packet and at or below the
  balance limit;
* flow status never reports more spent than granted plus one maximum packet,
  or more sent than queued, and no grant message is ahead of the destination;
* packets of a flow are delivered in packet-number order;
* from every reachable state a state can be reached in which every packet has
  been delivered or dropped, every flow is closed with no reservation and every
  plane is empty (rumur liveness).

Message model abstractions
~~~~~~~~~~~~~~~~~~~~~~~~~~

The model leaves these out or abstracts them:

* Time is not counted. Reorder skips a gap, the write-off gives up bytes and
  reassembly drops a partial packet only once no cell that could fill the gap
  is left in a plane. This stands for timeouts that exceed the plane skew.
* The refresh and the poll fire only while no message of the flow is in
  flight. Every append to a needy VOQ sends flow status, so the status step is
  one packet.
* Reorder accepts cells within half the sequence space, the sender stays within
  three numbers of the release point, and a cell is lost only while at most two
  numbers are outstanding. The real sequence space is far larger than the
  number of cells in flight.
* A VOQ holds one packet besides the one in progress.
* The runs with two flows, which exercise the quota and the competition for
  buffer room, use a buffer of 5 slots and no faults, and the liveness run with
  two flows holds one cell in the data plane.
* Multicast, the DWRR, the shapers and the throttling thresholds are not
  modeled. The restart handshake has its own model.

Reorder model
~~~~~~~~~~~~~

``bvx_reorder.m`` steps one reorder context cycle by cycle in the order of
operations given above. A source sends up to one cell per cycle into the
planes. Each cell reaches the context within a skew bound, counted in cycles
in which the timers run, and one cell arrives per cycle. The planes may lose
or duplicate one cell. An input stops the timers and holds the cells in the
planes for a limited number of cycles. In the run with liveness the source
sends nothing while the timers stop, so that no two cells fall due in the same
cycle. A second run lets the source send while the timers stop and checks
safety only.

======================  =======================================================
Parameter               Value in the model
======================  =======================================================
window                  8 entries
sequence numbers        modulo 32, starting at 26 so that they wrap
skew timeout            4 cycles
largest skew            3 cycles
cells in flight         up to 3
traffic                 9 cells
faults                  1 loss or duplication
timer stops             up to 2 cycles
======================  =======================================================

The model checks that the released sequence numbers increase strictly, so no
cell leaves out of order or twice, that every waiting cell lies in the window
at its own index, and that the first copy of every cell that arrives within
the skew bound is stored rather than dropped as late or as a duplicate. It
also checks that from every state a state can be reached in which no cell
waits. It starts unsynchronized, so the rebase is covered. It leaves out the multicast
idle rebase, more than one context, reassembly, and a multi-cycle search for
the lowest waiting cell, which the model finds within the cycle.

Restart model
~~~~~~~~~~~~~

``bvx_restart.m`` holds the restart handshake of two adapters over one plane
that holds three messages in any order and loses or duplicates up to two of
them. Software resets either adapter up to twice, and restart numbers are
modulo 8. Each adapter sends up to three data cells tagged with its epoch.
Ghost fields record the life of each adapter in which a cell was sent. The
model checks that a cell is accepted only if it was sent in the receiver's
present life and in the sender life that the receiver has synchronized with,
that two completed handshakes agree on both numbers, and that from every state
both handshakes can complete. It leaves out what a reset clears in the credit
and reorder state. A restart number that is exactly half the range away from
the recorded one counts as new, so that a card reset many times cannot stall
the handshake.

Results
~~~~~~~

The table gives one run of ``make model`` on an eight-core machine that was
shared with other work. The whole target took about 6 minutes.

====================================  ===========  =============  ========
Run                                   States       Rules fired    Time (s)
====================================  ===========  =============  ========
message model, liveness               1,365,914    8,224,303      60
message model, two faults             3,866,070    29,667,212     52
message model, two flows              1,970,532    12,349,340     34
message model, two flows, liveness    1,200,586    7,256,193      83
reorder model, liveness               334,253      2,691,165      30
reorder model, sends during stops     953,784      7,379,580      8
restart model, liveness               90,116       734,470        2
====================================  ===========  =============  ========

Every variant run fails with the expected error within a few seconds.

Cases for the tests
-------------------

Each case below is a counterexample that a model produced while its rules were
being settled, written out so that it can become a directed test. The rule
variant that reproduces it in the model is named in parentheses. Unless a case
says otherwise, cells are 256 bytes, the credit is 512 bytes and the fault is
injected by the plane model.

1. Flow closed while a packet is still arriving (``CLOSE_ON_ARRIVED``). A VOQ
   sends one 64-byte packet under a 512-byte grant. A 600-byte packet (three
   cells) is then queued and reported, and the balance of 448 bytes lets it
   leave whole. Delay its last cell in a slow plane. Expected: the flow stays
   open after arrived bytes pass the granted total and closes only when the
   last cell has arrived. No cell is counted as arriving unreserved.
2. Credit spent on a packet the destination has not seen (``NO_ECHO_LIMIT``).
   A VOQ reports one 64-byte packet and receives a 512-byte grant that echoes
   one cell. Queue a second 64-byte packet before the grant arrives. Expected:
   the second packet stays in the VOQ until a grant message echoes a
   queued-cells total that covers it, the source sends flow status on the
   append, and the destination raises the echo and answers. Its cell arrives
   inside the reservation.
3. Sent total reported before the packet has left (``SENT_AT_START``). Start
   a two-cell packet and hold its second cell in the dispatcher, by preempting
   it with a higher class, for longer than the write-off time. Expected: flow
   status does not count the packet as sent until its last cell leaves, the
   destination writes nothing off, and the second cell arrives inside the
   reservation.
4. Final flow status lost (``NO_POLL``). A VOQ spends its whole credit on one
   packet and the flow status that reports it is dropped. Expected: the
   destination polls the open flow at the refresh time, the source answers with
   flow status, the flow closes and its reservation returns to zero.
5. Lost cell holds a flow open (``NO_WRITE_OFF``). Drop one cell of a two-cell
   packet. Expected: after the write-off time the destination writes off the
   missing bytes, the flow closes with no reservation left, reassembly drops
   and counts the partial packet, and the next packet of the VOQ is granted and
   delivered.
6. Aged credit never granted again (``ACTIVE_WITHOUT_AGED``). A VOQ queues a
   256-byte packet, receives 512 bytes of credit and sends the packet. The
   remaining 256 bytes age. Queue another 256-byte packet. Expected: flow
   status shows queued plus aged (768) ahead of granted (512), the destination
   grants again, and the packet leaves within one credit loop. Repeat with the
   excess removed by the clamp instead of aging.
7. Skew timeout equal to the skew (``SKEW_TIMEOUT`` set to the skew). Deliver
   cell n + 1 of a source, then cell n. Expected: when n arrives one cycle
   before the timeout of n + 1 expires, n is stored and released first. When it
   arrives in the cycle in which the timeout expires, n + 1 leaves first and n
   is dropped as late. Run both with the timer clock stopped for some cycles in
   between, which must shift the boundary by exactly those cycles.
8. Arrival classified against a stale release point (``NO_BYPASS``). Let the
   timeout of cell n + 1 expire, with n missing, in the cycle in which n
   arrives. Expected: n is compared with the release point after the release
   (n + 2), dropped as late and counted. It is never written into the window.
9. Timers running during an overrun stall. Fill the window so that an arriving
   cell overruns it while cells wait below the overrun target. Expected: the
   arrival stage stalls, the cells below the target leave one per cycle, and no
   waiting cell ages until the held cell has been stored, including in the
   cycle that stores it.
10. Cells after a rebase. On an unsynchronized context, deliver cell s, then
    s + 1 to s + 5, then s - 2, all within the skew. Expected: each later cell
    slides the window at once without a stall and is counted as an overrun,
    cell s - 2 is stored, and the release order is s - 2, s, s + 1 and so on,
    with s - 1 skipped after the timeout.
11. Long timer stop (``reorder_long_hold``). Keep link flow control toward one
    plane asserted, so that the timers stop, while another plane delivers more
    cells of the same source than the window holds beyond the missing cell.
    Expected with the present rules: the window overrun skips the missing cell
    and it is dropped as late when its plane resumes. The window only covers
    the cells one source can send within the largest skew plus the longest
    timer stop, so the egress must bound how long the timers stop. The test
    must pass with stops up to that bound.
12. Cell from before a peer's restart. Adapter B has sent cells up to sequence
    number 20,000 to adapter A, and A is reset. Deliver one of B's old cells to
    A after A's restart message but before B has answered. Expected: A drops it
    for its epoch and counts it, its reorder context stays unsynchronized, and
    A rebases on B's first cell of the new epoch, sequence number 0. The
    restart model shows the loss of this check (``NO_EPOCH``).
13. Lossless multicast into one adapter. With 128 adapters and 128-byte cells,
    127 sources each send one 9,216-byte lossless multicast packet to a group
    that includes adapter A, and the planes interleave the cells. Expected:
    every packet completes at A with no drop and no admission stall, and unicast
    traffic to A keeps its throughput. It needs the permits enabled on every
    adapter, with a pool small enough that ``T x L x M`` leaves unicast its room.
    ``mc_incast_127`` runs this case with permits enabled and A as the home,
    ``mc_permit_source`` makes A a source beside unicast with a peer as the home,
    and ``mc_permit_pool_one`` gives each class one permit, so that sources wait
    for each other.
