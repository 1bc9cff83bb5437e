==========================================
Bequia-TM Interface Specification
==========================================

1. Function
===========

Bequia-TM is the egress traffic manager of a 100 Gb/s router with up to 16
Ethernet ports. Frames arrive on one 512-bit AXI4-Stream with a queue ID in
``tuser``. Each admitted frame is cut into 64-byte cells, stored in a shared
buffer of 16,384 cells and linked onto one of 8,192 queues. A four-level
scheduler (port, site, service, queue) with dual-rate shapers picks frames, and
they leave on one 512-bit AXI4-Stream whose ``tdest`` names the port. Each port
also has an express queue for PTP frames, which bypasses the scheduler. Two
priorities can be made lossless. For them the block asserts PFC XOFF towards
each ingress port and holds a headroom reserve.

The block has two clock domains. The core domain (``clk``, 360 MHz) holds the
datapath, the state and the configuration. The APB domain (``pclk``, up to
100 MHz, asynchronous to ``clk``) holds only the APB slave. The register bridge
between them needs ``pclk`` below two thirds of the ``clk`` frequency. Each
domain has its own active-low asynchronous reset.

In this document a slot is two core cycles. The block makes at most one
admission decision, one enqueue and one scheduling decision per slot, and
writes and reads at most one cell per cycle.

2. Ports
========

The ports are listed in the following table. Inputs are sampled on the rising
edge of the clock given with them and are ignored while the named reset is
asserted. An output holds the value given with its reset while that reset is
asserted.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 9 12 43

   * - Port
     - Dir
     - Width
     - Clock
     - Reset
     - Description
   * - ``clk``
     - in
     - 1
     - none
     - none
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - async
     - none
     - Core reset, active low. Asserted asynchronously and released inside the
       block through a two-stage synchronizer on ``clk``. Held asserted
       for at least two cycles of its clock
   * - ``s_axis_tvalid``
     - in
     - 1
     - ``clk``
     - ``rst_n``
     - Ingress beat valid
   * - ``s_axis_tready``
     - out
     - 1
     - ``clk``
     - ``rst_n``, 0
     - Ingress beat accepted when high with ``s_axis_tvalid``
   * - ``s_axis_tdata``
     - in
     - 512
     - ``clk``
     - ``rst_n``
     - Ingress data, byte 0 in bits 7:0
   * - ``s_axis_tkeep``
     - in
     - 64
     - ``clk``
     - ``rst_n``
     - Ingress byte enables
   * - ``s_axis_tlast``
     - in
     - 1
     - ``clk``
     - ``rst_n``
     - Last beat of a frame
   * - ``s_axis_tuser``
     - in
     - 103
     - ``clk``
     - ``rst_n``
     - Frame attributes, sampled on the first beat (section 3.1)
   * - ``m_axis_tvalid``
     - out
     - 1
     - ``clk``
     - ``rst_n``, 0
     - Egress beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - ``clk``
     - ``rst_n``
     - Egress beat accepted
   * - ``m_axis_tdata``
     - out
     - 512
     - ``clk``
     - not reset
     - Egress data
   * - ``m_axis_tkeep``
     - out
     - 64
     - ``clk``
     - ``rst_n``, 0
     - Egress byte enables
   * - ``m_axis_tlast``
     - out
     - 1
     - ``clk``
     - ``rst_n``, 0
     - Last beat of a frame
   * - ``m_axis_tdest``
     - out
     - 4
     - ``clk``
     - ``rst_n``, 0
     - Egress port
   * - ``m_axis_tuser``
     - out
     - 82
     - ``clk``
     - ``rst_n``, 0
     - {timestamp 80, express 1, error 1} (section 5.1)
   * - ``credit_return``
     - in
     - 16
     - ``clk``
     - ``rst_n``
     - A one-cycle pulse on bit p returns one beat of space in port p's MAC
       transmit FIFO
   * - ``pfc_pause``
     - in
     - 16 x 8
     - ``clk``
     - ``rst_n``
     - Level. Bit c of port p (index 8p + c) pauses egress priority c of port p
   * - ``pfc_xoff``
     - out
     - 16 x 8
     - ``clk``
     - ``rst_n``, 0
     - Level. Bit c of ingress port i (index 8i + c) asks the upstream peer on
       port i to stop priority c
   * - ``pclk``
     - in
     - 1
     - none
     - none
     - APB clock
   * - ``presetn``
     - in
     - 1
     - async
     - none
     - APB reset, active low. Asserted asynchronously and released inside the
       block through a two-stage synchronizer on ``pclk``. Held asserted
       for at least two cycles of its clock
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - ``pclk``
     - ``presetn``
     - APB4 control
   * - ``paddr``
     - in
     - 20
     - ``pclk``
     - ``presetn``
     - APB byte address
   * - ``pwdata``
     - in
     - 32
     - ``pclk``
     - ``presetn``
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - ``pclk``
     - ``presetn``
     - Ignored. Every write writes the whole register
   * - ``pprot``
     - in
     - 3
     - ``pclk``
     - ``presetn``
     - Ignored
   * - ``pready``
     - out
     - 1
     - ``pclk``
     - ``presetn``, 0
     - APB transfer complete
   * - ``prdata``
     - out
     - 32
     - ``pclk``
     - ``presetn``, 0
     - APB read data
   * - ``pslverr``
     - out
     - 1
     - ``pclk``
     - ``presetn``, 0
     - APB error, valid with ``pready``

3. Ingress
==========

3.1 Frame format
----------------

A frame is a run of beats that ends with ``s_axis_tlast``. Frames are never
interleaved, so the first beat after reset or after a last beat is a start of
frame (SOP). ``s_axis_tuser`` is read on the SOP beat only. Its fields are
given in the following table, most significant first.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 102:23
     - timestamp
     - Ingress timestamp, carried unchanged to egress for express frames
   * - 22:21
     - color
     - 0 green, 1 yellow, 2 red, 3 treated as red
   * - 20:18
     - prio
     - Ingress priority, used for lossless accounting
   * - 17:14
     - in_port
     - Ingress port
   * - 13:0
     - qid
     - Queue ID

Queue IDs 0 to 8,191 name the regular queues. Queue q is queue q mod 8 of
service q / 8. Queue ID 8,192 + p names the express queue of egress port p.
Any other queue ID is invalid.

3.2 Cells and byte enables
--------------------------

Every kept beat of an admitted frame is stored as one 64-byte cell, so a
frame's cell count is its number of kept beats. Every beat except the last must
have ``tkeep`` all ones. The last beat must have a non-zero ``tkeep`` that is
contiguous from byte 0. A beat that breaks this rule is still stored, and the
frame is marked in error.

The byte count of the last cell is the index of the highest set ``tkeep`` bit
of the last kept beat plus one, or zero when ``tkeep`` is all zero. The frame
length is 64 x (cells - 1) plus that byte count.

3.3 Length limit
----------------

Each ingress port has a maximum frame length (PORT_MAX_LEN). Express queues
use EXPRESS_MAX_LEN instead. Values of either above 9,216 act as 9,216. A frame
that is longer than its limit, or that has more than ceil(limit / 64) beats
even when the extra beats hold no bytes, keeps only its first
ceil(limit / 64) beats, and the beats after them are accepted and discarded.
Its last cell holds limit - 64 x (cells - 1) bytes whatever the ``tkeep`` of
that beat, and the frame is marked in error. A limit of zero keeps one beat
with no bytes. A frame exactly at the limit is not in error.

3.4 Flow control
----------------

Apart from the post-reset sweep (section 9), ``s_axis_tready`` falls when the
skid buffer is full, when eight frames are between their SOP and their decision
or write, when no cell can be written in that cycle, and to pace frames of one
beat to one per slot. At 100 Gb/s of 64-byte frames (148.8 Mpps)
``s_axis_tready`` does not hold back traffic.

4. Admission
============

4.1 Decision
------------

Admission decides once per frame from the occupancy at one cycle between the
acceptance of the SOP beat and eight cycles later. Every beat of every earlier
admitted frame is charged by then. The frame's own beats are not counted. A
release (section 4.6) takes effect after the frame's last cell was read and no
later than the cycle in which the frame's last beat is first presented on
egress with ``m_axis_tvalid``, so a release in that window may or may not be
seen by a decision. A dropped frame writes no cell and charges nothing.

The tests are made in the following order, and the first that applies gives the
outcome.

.. list-table::
   :header-rows: 1
   :widths: 5 30 65

   * - Step
     - Frame
     - Outcome
   * - 1
     - Invalid queue ID
     - Dropped, reason 1 (invalid queue)
   * - 2
     - Regular queue with QCFG.enable clear
     - Dropped, reason 2 (disabled)
   * - 3
     - Express queue of port p
     - Dropped, reason 9 (express port disabled), when PORT_CTRL[p].enable is
       clear. Dropped, reason 7, when port p already holds 16 reserved express
       entries. Dropped, reason 8, when the express pool has fewer than N cells
       free. Dropped, reason 10 (express share), when E[p] + N is above the
       port share S (section 4.7). Otherwise admitted to the express pool and
       one entry reserved
   * - 4
     - Lossless: ``prio`` equals the priority of an enabled lossless class c
     - Pair (in_port, c). Admitted to the shared pool when the pair's shared
       count is below XOFF_THRESH and the shared pool has at least 144 cells
       free. Otherwise admitted to the headroom pool when the pair's headroom
       count is below HEADROOM. Otherwise dropped, reason 6 (headroom)
   * - 5
     - Lossy, any other frame
     - Dropped, reason 3, when the shared pool has fewer than 144 cells free.
       Dropped, reason 4, when the queue's cell count is at or above its
       dynamic threshold. Dropped, reason 5, when WRED drops it. Otherwise
       admitted to the shared pool

The shared pool's free count is SHARED_LIMIT - SHARED_USED, or zero when that is
negative. The express pool's free count is EXPRESS_LIMIT - EXPRESS_USED. An
express entry is reserved at the decision and freed when the express frame
starts on egress, so two express frames in quick succession never share one
entry. N, E[p] and S are defined in section 4.7.

4.2 Pools and counts
--------------------

The shared, headroom and express pools and the per-pair counts are charged one
cell for each kept beat of an admitted frame as the beat is accepted (beats
accepted before the decision are charged at the decision). The pair index is
i = 2 x in_port + c, where c is the lossless class (0 or 1). A lossless frame
in the shared pool adds to its pair's shared count, and a frame in the headroom
pool to its pair's headroom count.

Each regular queue has a cell count, which is charged with the frame's cells
when its last beat is accepted. A decision sees the count of every earlier frame
of its queue.

The shared pool size is set by software. With every pair enabled it should be
16,384 cells less the sum over enabled pairs of (HEADROOM + G) and less
EXPRESS_LIMIT, where G is the pair's port maximum frame in cells. A pair then
always has room to complete a frame admitted to its headroom.

4.3 Dynamic threshold
---------------------

The queue's threshold is the shared pool's free count scaled by alpha. With the
queue's 4-bit alpha code a, the threshold is free x 2^(a - 8), computed by
shifting: free << (a - 8) when a is 8 or more, and free >> (8 - a) otherwise.
The frame is dropped when the queue's cell count is at or above the threshold.

4.4 WRED
--------

WRED applies to lossy frames of a queue whose QCFG.wred_en is set. Each queue
has an average, a 23-bit value with 8 fraction bits, zero after reset. At every
decision for a regular queue that passes steps 1 and 2, lossless and lossy
alike, the average is updated with the profile's weight w:

   avg = avg + (((count << 8) - avg) >>> w)

where count is the queue's cell count and the shift is arithmetic. The test
then uses the integer part A = avg >> 8 and the profile's values for the
frame's color (reserved color 3 uses the red values).

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - A < MIN
     - Pass
   * - A >= MAX
     - Drop
   * - Otherwise
     - Drop when (A - MIN) x SLOPE, taken to full precision, is greater than
       the LFSR value

The LFSR is a 32-bit Galois register. Its next value is (L >> 1) XOR
0x8020_0003 when bit 0 of L is set, and L >> 1 otherwise. It steps once after
every admission decision, whatever the outcome, and the test uses the value
before the step. Software can read and write it at LFSR (section 8.3).

4.5 Lossless pairs and XOFF
---------------------------

Each pair has an XOFF state. XOFF is asserted when the pair's shared count
reaches XOFF_THRESH or its headroom count is above zero. It is released when
the shared count is at or below XON_THRESH and the headroom count is zero.
XOFF_THRESH must be above XON_THRESH. The bits of a class that is not enabled
stay low. The state drives ``pfc_xoff`` bit (in_port, prio of class c). The
output changes within 10 cycles of the accepted beat or release that crosses
the threshold. When both classes name one priority, class 0 admits the frames
and the output bit is asserted while either pair is in XOFF.

The headroom reserve R of a pair, in cells, must cover the upstream response
time T (up to 4 us) and the XOFF latency L (10 cycles, 27.8 ns):

   R = 2 x ceil(rate x (T + L) / (85 bytes x 8)) + G

This counts two cells for every 85 bytes of wire time, the worst case of
65-byte frames, plus one maximum frame (G cells) that may be in transmission.
For a 25 Gb/s port, T = 4 us and G = 144, R is 442 cells. No lossless frame is
dropped while its pair's headroom count is below R.

4.6 Release
-----------

When the last cell of a frame has been read for egress, its cells are released.
The frame's pool is reduced by its cell count, and so is its pair count (the
shared count of a lossless frame in the shared pool, the headroom count of a
frame in the headroom pool) and, for a regular queue, its queue's cell count.
The lossless classes must not be changed while lossless frames are buffered.

4.7 Express port shares
-----------------------

Every egress port may hold at most its own share of the express pool, so that
express frames held by a disabled port never block sync traffic of the other
ports. The quantities of the express tests of step 3 are given in the
following table. Divisions round down, and EXPRESS_MAX_LEN is taken after the
clamp of section 3.3.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Name
     - Value
   * - N
     - Cells of the longest express frame, max(1, ceil(EXPRESS_MAX_LEN / 64))
   * - S
     - Share of each port in cells, max(N, EXPRESS_LIMIT / 16)
   * - E[p]
     - Express cells of egress port p (EXPRESS_PORT_USED[p]), charged one cell
       for each kept beat of an admitted express frame of port p as the beat
       is accepted, and reduced by the frame's cell count at its release
       (section 4.6)

The enable tested at step 3 is PORT_CTRL[p].enable at the decision.

Because a frame takes at most N cells and the frames of one port are
admitted only while E[p] + N is at most S, E[p] never exceeds S under a steady
configuration. With EXPRESS_LIMIT at least 16 x N the shares together fit the
pool, so a frame that passes the share test also passes the pool test. With a
smaller EXPRESS_LIMIT every share is N, and the pool test (reason 8) decides
between ports.

The edge cases are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Port disabled between a frame's decision and its last beat
     - The decision stands. The frame is written, counted in E[p] and
       EXPRESS_USED, and placed in the port's express FIFO at its last beat.
       It waits there with its entry until the port is enabled again, and
       then leaves in arrival order
   * - Express frames waiting on a port that is disabled
     - They keep their entries and cells, at most 16 entries and S cells.
       New express frames for the port are dropped with reason 9 while it is
       disabled. The other ports keep their own shares
   * - Port enabled while E[p] + N is above S
     - Enabling changes no count. Frames for the port are dropped with
       reason 10 until the waiting frames leave and their releases bring
       E[p] + N down to S
   * - EXPRESS_LIMIT or EXPRESS_MAX_LEN written under traffic
     - N and S follow the new values from the next decision on. Frames
       already held above a smaller share stay, and the port's frames are
       dropped with reason 10 until E[p] + N is at most S

5. Egress
=========

5.1 Beats
---------

Each frame leaves as its cells in order, one beat per cell, with
``m_axis_tlast`` on the last. ``m_axis_tkeep`` is all ones except on the last
beat, where its low bits cover the byte count of the last cell (all zero when
that count is zero). The data of bytes whose ingress ``tkeep`` bit was clear is
undefined. ``m_axis_tdest`` is the egress port. ``m_axis_tuser`` is
{timestamp, express, error}: the timestamp is the ingress timestamp bit for bit
for express frames and zero otherwise, express marks an express frame, and
error marks a frame in error (section 3). All three hold the same value on
every beat of a frame. Beats of frames for different ports may interleave.
The AXI4-Stream rules hold under any ``m_axis_tready`` pattern.

5.2 Credits
-----------

Each port has a credit count, which is the space in its MAC transmit FIFO in
beats. Every beat that the block reads for a port takes one credit, and every
``credit_return`` pulse on an enabled port gives one back. A return that would
take the count above the port's limit leaves it at the limit and sets the
port's sticky bit in CREDIT_ERR.

Every port is disabled after reset. Writing PORT_CTRL with enable set, when it
was clear, loads the credit count with the limit. Returns on a disabled port
are ignored, except while a frame started before the disable is still being
read, so that the frame can finish. Disabling a port leaves its credit count
as it is. A disabled port starts no frame, and a frame already started
finishes. Software must flush the port's MAC transmit FIFO, including any
partial frame, before it enables the port. The flush must follow the last
beat of a frame started before the disable, because beats of that frame
still leave on egress after the disable.

5.3 Frame start and express frames
----------------------------------

A frame starts on its port only when the read of its first cell is granted,
which needs a credit. At that moment, if the port's express queue holds a frame
and the port's express cap bucket is not negative, the express frame starts.
Otherwise the oldest scheduled frame waiting for the port whose priority is not
paused at that moment (section 10) starts. Express frames of a port leave in
arrival order.

An express frame can start from 24 cycles after its last beat is accepted. A
frame that starts on the port before then counts as the frame in progress. A
sync frame therefore waits only for the frame already started on its port.
From the acceptance of its SOP beat to the presentation of its first egress
beat, an express frame waits at most 120 cycles plus the time the port needs
to send the frame in progress at its credit rate, when its cap allows it and
``m_axis_tready`` is high.

The block reads at most one cell per cycle, at most one cell per port every
four cycles, and never the last cell of two frames in consecutive cycles. One
port can thus carry 46 Gb/s.

When several ports can be read in one cycle, the ports whose credit count is
above half their limit form the first group. The other ports are read only
when the first group is empty. A port whose last cell is held back by the rule
above is in neither group in that cycle, and the read goes to another port.
In the first group, the candidates are the ports that offer the last cell of
a frame, or every port of the group when none does, and the read goes to the
next candidate in round robin that no other candidate outranks. The second
group is served in round robin. The reads of last-cell candidates of the
first group follow a round robin order of their own, and all other reads
share another.

The read rate g of a port is the number of its cell reads granted in the
latest complete window of W cycles (section 6.3), with windows counted from
reset. A grant counts in the window that holds the cycle after it, and the
rates of a window apply to the grants from the second cycle of the next. Port
q outranks port p when g(q) > g(p) + floor(g(p) / 4).

6. Scheduling
=============

6.1 Hierarchy
-------------

Port p owns sites PORT_SITES[p].first to PORT_SITES[p].last. Site s owns
services SITE_SERVICES[s].first to SITE_SERVICES[s].last, and each service also
names its parent site in SERVICE_PARENT. Service v owns queues 8v to 8v + 7.
Queue index k = q mod 8 has egress priority PRIO_MAP[k], which is the priority
tested against ``pfc_pause`` and used to pick the port's descriptor FIFO. The
ranges and parents must agree (section 12).

6.2 Eligibility
---------------

A queue is eligible when it holds a frame and its priority is not paused for
the decision (section 6.4). A service or site is in its committed state when
its CIR and PIR buckets are both non-negative and its CIR rate is not zero, and
in its excess state when only its PIR bucket is non-negative and its PIR rate
is not zero. A node with a negative PIR bucket is not eligible. A service or
site with no eligible queue below it is not eligible. Room in the descriptor
FIFOs is not an eligibility term at any level.

6.3 Policies
------------

A service serves its queues 0 and 1 by strict priority, queue 0 first, and
queues 2 to 7 by DWRR with a per-queue quantum. A backlogged strict-priority
queue whose priority is not paused therefore takes all the bandwidth that the
shapers of its service, site and port allow, and the DWRR queues of the service
get none of it.

A site serves its services, and a port its sites, as follows. Children in their
committed state are served first, in round robin. Children in their excess
state are then served by DWRR with a per-node quantum.

DWRR works on a signed deficit per child. The child at the DWRR pointer is
served while its deficit is positive. Each frame it sends in its excess state
takes its length from the deficit. When a frame leaves the deficit at zero or
below, the child's quantum is added for its next turn and the pointer moves on,
so an overdraft is carried. A child whose deficit is still zero or below when
its turn comes gets another quantum and is passed over. When a child becomes
empty its turn ends, and its deficit becomes the lesser of its deficit and
zero, plus its quantum. Every deficit starts at 9,216 after reset, and a
quantum of zero acts as one byte. Quanta should be at least the maximum frame
length. Smaller quanta give the same shares at a lower decision rate.

Frames picked in a node's committed state are not charged to its deficit, so
committed traffic does not use up the node's share of the excess.

A child is owed a turn when the DWRR pointer passes over it while the child
holds work and is shaped out. A service is shaped out when its PIR bucket is
negative, and a site when its PIR bucket is negative or when no service of it
that holds work has a non-negative PIR bucket. This covers the child whose
turn was in progress when a bucket went negative and every child whose turn
the pointer skips for that reason. A service holds work when one of its
queues holds a frame, and a site when one of its services does, whatever
their pause. Both terms are taken as the decision that moves the pointer saw
them when it searched the parent. A child is owed at most two turns. A child that
is owed a turn is served ahead of the pointer whenever it is eligible, after
the children in their committed state. Such children are taken in order from
the pointer, and serving one of them does not move the pointer. Their frames
are taken from their own deficits. When a frame leaves the deficit of a child
served ahead of the pointer at zero or below, its quantum is added as at any
turn end and the child is owed one turn fewer. A child picked ahead of the
pointer with a deficit of zero or below gets its quantum and is owed one turn
fewer without being served. A child that becomes empty is owed no turn. A
child that is owed a turn and is the first eligible child from the pointer
takes its turn at the pointer, which leaves its owed turns unchanged.

A service's owed turns also act while other sites hold its port's pointer. A
site that is eligible but not owed a turn itself is visited ahead of the
port's pointer, in the same order as the sites that are owed a turn, when
one of its services that is owed a turn is eligible and the site's deficit
is positive. A visit serves only the site's eligible services that are owed
a turn, taken from the site's pointer as above, each in its excess state.
The frame is taken from the site's deficit as well, and that is the only
change a visit makes at the site's level. It ends no turn of the site and
adds no quantum, even when the site becomes empty, and it leaves the port's
pointer and the site's owed turns unchanged. A site whose deficit a visit
leaves at zero or below is passed over at its next turn, which costs that
decision.

A service counts for visits at most 70 cycles after it is owed a turn, holds
a frame and conforms (its PIR bucket is not negative and its PIR rate is not
zero), or after the commit of the last decision at its site if that is
later, plus one cycle for each access to SERVICE_PARENT and each visit of any
site in that time. A visited service that is still owed a turn and conforms
after its frame counts again from the fourth cycle after the commit. VMISS counts the decisions that
serve nothing because a site or a visit found no eligible service, and not
the decisions that pass over a child without credit.
The deficit of a visited site is positive when its decision starts, and in a
steady configuration no other decision writes it before the commit, so a
visit overdraws it by at most one frame.

Each pass of the pointer gives a child at most one turn, either at the
pointer or owed, so the long-run shares of DWRR are unchanged and a child can
run at most two turns ahead of the pointer. Visits take their frames from
the site's deficit, add no quantum and need the deficit positive, so they
leave each site its quantum's share of its port. A shaped service that needs less than one
quantum for each pass of its site's pointer keeps owed turns in hand. It is
then served as soon as its PIR bucket allows, whichever site holds the port's
pointer, and does not lose tokens at its burst while the pointers serve its
siblings and the other sites. A shaped site that needs less than one quantum
for each pass of its port's pointer is served in the same way.

Pause does not change a deficit. A queue, service or site that is not
eligible because its priorities are paused keeps the deficit it holds, the
pointer passes over it without adding a quantum, and it continues with that
deficit at its next turn after the release. Pause alone never makes a turn
owed.

Each port has one descriptor FIFO per egress priority, of depth D. A decision's
descriptor waits in the FIFO of its port and priority from the decision's
commit until its frame starts (section 5.3). For readiness a frame of n bytes
counts as max(1, ceil(n / 64)) cells. The values are given in the following
table.

.. list-table::
   :header-rows: 1

   * - Symbol
     - Value
     - Meaning
   * - D
     - 4
     - Descriptor FIFO depth per port and priority
   * - K
     - 3
     - Waiting descriptors in unpaused priorities below which a port is ready
   * - L
     - 5
     - Waiting cells in unpaused priorities below which a port is ready
   * - H
     - 16 cycles
     - Urgency horizon
   * - W
     - 256 cycles
     - Rate window

A port is ready when all of the following hold:

- the port is enabled (PORT_CTRL.enable) and its PIR bucket is not negative;
- one of its queues is eligible under the port's current ``pfc_pause``;
- no decision of the port is in flight, which is the case from the slot in
  which the port is picked to the slot in which that decision commits;
- the descriptors waiting in its priorities that are not paused number fewer
  than K, and hold fewer than L cells.

The test sees the port's previous decision as done, with its descriptor
waiting, its charge taken from the port PIR bucket and its queue popped.
A priority that is not paused holds fewer than K descriptors when a decision
starts, and only that decision can add to it. Because K is not above D, a
commit always finds room in its FIFO. A commit that finds its FIFO full is a
design error.

The rate r of a port is the number of ``credit_return`` pulses it received in
the latest complete window of W cycles, and its frame rate f is the number of
its scheduled frames that started (section 5.3) in the same window. Windows
start at the end of the reset sweep. A pulse or frame start counts in the
window that holds the cycle after it, and the counts of a window apply to the
picks of the next window. A ready port is urgent when the cells c waiting in
its unpaused priorities would be sent in fewer than H cycles at that rate,
that is when c x W / H < r. A port whose credits did not return in the latest
window is never urgent.

Port q outranks port p when f(q) > f(p) + floor(f(p) / 4). Ports of one line
rate and frame size start nearly the same number of frames a window, and the
margin keeps them from outranking each other.

In each slot one ready port is picked. The candidates are the urgent ready
ports, or every ready port when none is urgent. The pick is the next
candidate in round robin that no other candidate outranks. The two groups of
candidates each keep their own round-robin pointer, which moves past the port
it picks. Ports do not share bandwidth, so the port CIR bucket orders nothing.
A port picked while its CIR bucket is non-negative is charged in its committed
state (section 7.2).

6.4 Pause
---------

Pause masks eligibility at every level, so a paused priority is not scheduled.
The port's ``pfc_pause`` vector is sampled in the cycle in which the port is
picked. The site, service and queue picks of that decision treat a priority as
paused when it is paused in the sample or in the current vector, so a priority
released during a decision is never picked by it. A decision whose picked
queue's priority is paused at its commit pops no frame and charges no bucket
or deficit, and only the DWRR turns that it passed over advance.

Descriptors already waiting in a port's FIFO when their priority is paused stay
there until the pause is released, and only the frame already started
continues. They do not count towards the port's K and L while the priority is
paused.

6.5 Rate
--------

The scheduler makes one decision a slot (180 M decisions/s). A port's
decisions start at least four slots (8 cycles) apart, so one port can take
45 M decisions/s, against 37.2 M frames/s for a 25 Gb/s port of 64-byte
frames. Four ports at 25 Gb/s with 64-byte frames fill 83% of the slots.

The frame of a decision can start from 12 cycles after its port is picked,
and the readiness test counts a frame start from 4 cycles after the grant of
its first cell read. A frame decided as soon as a start has left its port
ready therefore starts at least 16 cycles after that start, and the frames
still waiting must cover that time on the line. A port of n-cell frames is
ready with at most min(K - 1, ceil(L / n) - 1) frames waiting. The following
table gives these frames for a 25 Gb/s port, and their line time together with
the frame just started, at 20 bytes of preamble and gap a frame.

.. list-table::
   :header-rows: 1

   * - Frame length (bytes)
     - Cells
     - Frames waiting
     - Line time (cycles)
   * - 64
     - 1
     - 2
     - 29.0
   * - 65
     - 2
     - 2
     - 29.4
   * - 128
     - 2
     - 2
     - 51.1
   * - 129
     - 3
     - 1
     - 34.3
   * - 256
     - 4
     - 1
     - 63.6
   * - 257
     - 5
     - 0
     - 31.9
   * - 9,216
     - 144
     - 0
     - 1,064

At any one length the loop has at least 13 cycles to spare. Frames of
different lengths can leave less: a 65-byte and a 129-byte frame waiting
together hold five cells, so the port is ready again only once the 65-byte
frame starts, with the 129-byte frame left to cover 27.0 cycles and 11 to
spare. The spare cycles cover the slots that the port loses to other ports and
the wait of its first cell read behind the reads of other ports.

An urgent port is passed over only by urgent ports that it does not outrank,
which start at least about four fifths as many frames as it does. A ready
port that is not urgent is passed over by every urgent port as well. A
25 Gb/s port of 64 or 65-byte frames has a rate r of about 26 or 52, so it is
urgent while at most one frame waits. It starts 26 or 27 frames a window, and
a 10 Gb/s port of such frames 10 or 11. With two 25 Gb/s, four 10 Gb/s and
ten 1 Gb/s ports, an urgent 25 Gb/s port therefore loses a slot only to the
other 25 Gb/s port, and only until their picks fall in different slots.

A site whose service vector has gone stale (for example after a topology
change) can cost a decision, which is counted in VMISS. In a steady
configuration no decision is lost.

6.6 Service bound
-----------------

A backlogged service is served within a bound set by the quanta of its site
and port. The bound B counts the bytes (frame lengths, without OVERHEAD) of
the other scheduled frames that start on the port between two frames of the
service, or before its first frame once it is backlogged. Express frames are
not counted. The symbols are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Symbol
     - Meaning
   * - M
     - Largest frame length queued under the port
   * - Q(x)
     - Quantum of node x in bytes, where a quantum of zero acts as one
   * - v, s, p
     - The service, its site and its port
   * - r
     - floor((M - 1) / Q(v)) + 1, the rounds of its site for which v can be
       passed over with a deficit at or below zero, plus one
   * - G
     - r x sum over the other services u of s of (Q(u) + M - 1)
   * - T
     - ceil((G + M) / Q(s))
   * - B
     - G + T x sum over the other sites t of p of (Q(t) + M - 1)

A child starts each turn with a deficit of at most its quantum and ends it
less than one frame below zero, so it sends at most Q + M - 1 bytes a turn.
Between two frames of v, each other service of s takes at most r turns and
s sends only their frames, at most G bytes. Site s sends more than
n x Q(s) - M bytes in n whole turns, so at most T - 1 whole turns of s fall
between the two frames of v, and every other site of p takes at most T turns
in that time.

The bound holds while no site or service of the port has a CIR rate, no PIR
bucket among them is negative, the priority of the service is not paused, and
no pause of another priority of the port is released in the interval. Before
the first frame of v, the frames already waiting in the port's descriptor
FIFOs of its unpaused priorities when v became backlogged are added to B, at
most K frames (section 6.3).

Each turn that a child is owed (section 6.3) when the interval starts can add
one turn of that child to the sums, whether it is taken at its parent's turn
or in a visit of its site. After reset, and after a quantum write
until the node's next turn ends or the node becomes empty, the deficit the
node holds (section 6.3) takes the place of Q in the sums for that node. With 16 sites a port, four services a site and
every quantum and M at 64 bytes, B is 381 + 7 x 15 x 127 = 13,716 bytes.

7. Shaping
==========

7.1 Buckets
-----------

Every port, site and service node has a committed (CIR) and a peak (PIR) token
bucket, and each express queue has a cap bucket. A rate register holds bytes
per core cycle x 2^26, so 64 kb/s is 1,491 units and keeps better than 0.1%
resolution. A bucket holds bytes with 26 fraction bits and saturates at its
burst. A rate of zero adds no tokens, and the node is then never in the state
that the bucket gates.

Buckets are refreshed round robin, each with RATE x P tokens for its period P:
service buckets every 64 cycles, site buckets every 32, port and express
buckets every 16.

7.2 Charging
------------

At each scheduling decision the frame length plus the port's OVERHEAD is taken
from the PIR buckets of the port, site and service, and from the CIR bucket of
each of them that was picked in its committed state. When an express frame
starts, its length plus OVERHEAD is taken from its cap bucket and from the
port's PIR bucket, which may go negative. Express frames never wait for the
port bucket.

7.3 Accuracy
------------

With refresh period P, a backlogged node shaped at rate r sends within one
maximum frame plus 2 x r x P bytes of its rate over any window. A maximum frame
here is the largest PORT_MAX_LEN in use plus the port's OVERHEAD. For a service
at 10 Gb/s that is one frame plus 444 bytes. For a window across a rate change,
r is the larger of the two rates.

The bound counts from the decisions of the node. A node that is eligible but
not yet picked, because a committed sibling, another node's decision, its
port's PIR bucket or its port's descriptor FIFOs come first, sends up to r
times that wait later than the bound assumes. It also assumes that r is below the node's share of its
parent under DWRR, so that the node is never held back by its deficit while
its PIR bucket is full.

8. Registers
============

8.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. Bits 19:16 of
``paddr`` select a window, and addresses with bits 19:18 equal to 2 select the
per-queue statistics. Reserved bits read zero and ignore writes.

ID, STATUS and SCRATCH are in the APB domain and answer at once, even while the
core is in reset. Every other register is in the core domain. A core access
crosses to the core, one at a time, and completes within 8 ``pclk`` cycles plus
96 ``clk`` cycles, even under full traffic.

``pslverr`` is set for an unmapped address, an address whose bits 1:0 are not
zero, a write to a read-only register, and any core access while the core is
in reset or in its post-reset sweep (STATUS.ready clear). A write that gets
``pslverr`` changes nothing, and a read that gets it returns zero.

8.2 Global window
-----------------

The global window is at 0x0_0000, as listed in the following table.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x4251_5415
     - Block identifier and revision
   * - 0x0004
     - STATUS
     - RO
     - 0
     - Bit 0 ready: the core is out of reset and has finished its sweep
   * - 0x0008
     - SCRATCH
     - RW
     - 0
     - Free for software
   * - 0x000C
     - FREE_CELLS
     - RO
     - 16,384
     - Cells on the free lists
   * - 0x0100 + 8r
     - DROP_COUNT[r]
     - RO
     - 0
     - Frames dropped for reason r (1 to 10), 32 bits, low and high word
   * - 0x0200 + 32p
     - TX_FRAMES[p]
     - RO
     - 0
     - Frames sent on port p, 32 bits, low and high word
   * - 0x0208 + 32p
     - TX_BYTES[p]
     - RO
     - 0
     - Bytes sent on port p, 48 bits, low and high word
   * - 0x0210 + 32p
     - EXPRESS_FRAMES[p]
     - RO
     - 0
     - Express frames sent on port p, 32 bits, low and high word

The fields of ID are given in the following table. Software identifies the
block by the block field alone, because the revision is raised with each
release.

.. list-table::
   :header-rows: 1
   :widths: 12 18 20 50

   * - Bits
     - Field
     - Value
     - Description
   * - 31:8
     - block
     - 0x42_5154
     - Block identifier, the ASCII characters ``BQT``
   * - 7:4
     - major
     - 1
     - Major revision
   * - 3:0
     - minor
     - 3
     - Minor revision

8.3 Admission window
--------------------

The admission window is at 0x1_0000, as listed in the following table. The
pair index i is defined in section 4.2.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - LOSSLESS
     - RW
     - 0
     - Bits 2:0 class 0 priority, bit 3 class 0 enable, bits 6:4 class 1
       priority, bit 7 class 1 enable
   * - 0x0004
     - SHARED_LIMIT
     - RW
     - 14,336
     - Shared pool size in cells (bits 14:0)
   * - 0x0008
     - EXPRESS_LIMIT
     - RW
     - 2,048
     - Express pool size in cells (bits 14:0)
   * - 0x000C
     - EXPRESS_MAX_LEN
     - RW
     - 2,048
     - Express frame limit in bytes (bits 13:0)
   * - 0x0010
     - SHARED_USED
     - RO
     - 0
     - Cells in the shared pool
   * - 0x0014
     - HEADROOM_USED
     - RO
     - 0
     - Cells in the headroom pool
   * - 0x0018
     - EXPRESS_USED
     - RO
     - 0
     - Cells in the express pool
   * - 0x001C
     - LFSR
     - RW
     - 1
     - WRED random value. Writing zero stores 1
   * - 0x0040 + 4p
     - PORT_MAX_LEN[p]
     - RW
     - 9,216
     - Ingress port maximum frame in bytes (bits 13:0)
   * - 0x0080 + 4p
     - EXPRESS_PORT_USED[p]
     - RO
     - 0
     - Express cells E[p] of egress port p (bits 14:0)
   * - 0x0100 + 16i
     - XOFF_THRESH[i]
     - RW
     - 0x7FFF
     - Shared count that asserts XOFF (bits 14:0)
   * - 0x0104 + 16i
     - XON_THRESH[i]
     - RW
     - 0
     - Shared count at or below which XOFF is released (bits 14:0)
   * - 0x0108 + 16i
     - HEADROOM[i]
     - RW
     - 0
     - Headroom reserve R in cells (bits 14:0)
   * - 0x010C + 16i
     - PAIR_STATUS[i]
     - RO
     - 0
     - Bits 14:0 shared count, bits 30:16 headroom count, bit 31 XOFF
   * - 0x0300 + 8i
     - XOFF_COUNT[i]
     - RO
     - 0
     - XOFF assertions, 32 bits, wraps
   * - 0x0304 + 8i
     - HEADROOM_HWM[i]
     - RW
     - 0
     - Highest headroom count since the last write. A write clears it (section
       10)
   * - 0x0400 + 64f + 16k
     - WRED_MIN[f][k]
     - RW
     - 0x7FFF
     - Profile f, color k (0 green, 1 yellow, 2 red), bits 14:0
   * - 0x0404 + 64f + 16k
     - WRED_MAX[f][k]
     - RW
     - 0x7FFF
     - Bits 14:0
   * - 0x0408 + 64f + 16k
     - WRED_SLOPE[f][k]
     - RW
     - 0
     - Bits 31:0
   * - 0x0430 + 64f
     - WRED_WEIGHT[f]
     - RW
     - 0
     - Bits 3:0

8.4 Queue configuration window
------------------------------

QCFG[q] for regular queue q is at 0x2_0000 + 4q. Its fields are given in the
following table.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Reset
     - Description
   * - 0
     - enable
     - 1
     - Frames to a disabled queue are dropped
   * - 4:1
     - alpha
     - 8
     - Dynamic threshold code, alpha = 2^(code - 8)
   * - 8:5
     - profile
     - 0
     - WRED profile
   * - 9
     - wred_en
     - 0
     - WRED applies to the queue's lossy frames

8.5 Scheduler window
--------------------

The scheduler window is at 0x3_0000, as listed in the following table. The
reset topology gives each port 16 sites, each site 4 services, and each
service its matching parent.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - PRIO_MAP
     - RW
     - 0xFAC688
     - Bits 3k+2:3k give the priority of queue index k. The reset value
       gives index k priority k
   * - 0x0004
     - VMISS
     - RO
     - 0
     - Decisions lost to a stale site vector, 32 bits, wraps
   * - 0x0040 + 4p
     - PORT_SITES[p]
     - RW
     - 16p, 16p + 15
     - Bits 7:0 first site, bits 15:8 last site
   * - 0x0400 + 4s
     - SITE_SERVICES[s]
     - RW
     - 4s, 4s + 3
     - Bits 9:0 first service, bits 25:16 last service
   * - 0x0800 + 4s
     - SITE_QUANTUM[s]
     - RW
     - 9,216
     - Bytes (bits 19:0)
   * - 0x1000 + 4v
     - SERVICE_PARENT[v]
     - RW
     - v / 4
     - Parent site (bits 7:0)
   * - 0x2000 + 4v
     - SERVICE_QUANTUM[v]
     - RW
     - 9,216
     - Bytes (bits 19:0)
   * - 0x8000 + 4q
     - QUEUE_QUANTUM[q]
     - RW
     - 9,216
     - Bytes (bits 19:0), for q mod 8 from 2 to 7. Other entries read zero and
       ignore writes

8.6 Shaper window
-----------------

The shaper window is at 0x4_0000, as listed in the following table. Node n is
port n for n below 16, site n - 16 for n from 16 to 271, and service n - 272
for n from 272 to 1,295.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000 + 16n
     - CIR_RATE[n]
     - RW
     - 0
     - Bytes per cycle x 2^26
   * - 0x0004 + 16n
     - CIR_BURST[n]
     - RW
     - 0
     - Bytes (bits 19:0)
   * - 0x0008 + 16n
     - PIR_RATE[n]
     - RW
     - 0xFFFF_FFFF
     - Bytes per cycle x 2^26
   * - 0x000C + 16n
     - PIR_BURST[n]
     - RW
     - 16,383
     - Bytes (bits 19:0)
   * - 0x6000 + 16p
     - XCAP_RATE[p]
     - RW
     - 0xFFFF_FFFF
     - Bytes per cycle x 2^26, express cap of port p
   * - 0x6004 + 16p
     - XCAP_BURST[p]
     - RW
     - 16,383
     - Bytes (bits 19:0)
   * - 0x7000 + 4p
     - OVERHEAD[p]
     - RW
     - 20
     - Bytes added to each frame of port p when charged (bits 7:0)
   * - 0x8000 + 16n
     - CIR_LEVEL[n]
     - RO
     - burst
     - Whole bytes, signed
   * - 0x8004 + 16n
     - PIR_LEVEL[n]
     - RO
     - burst
     - Whole bytes, signed
   * - 0xE000 + 16p
     - XCAP_LEVEL[p]
     - RO
     - burst
     - Whole bytes, signed

Buckets start full after reset. A level reads as a signed 22-bit count of
whole bytes, extended to 32 bits.

8.7 Dequeue window
------------------

The dequeue window is at 0x5_0000, as listed in the following table.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000 + 4p
     - PORT_CTRL[p]
     - RW
     - 0x2000
     - Bit 0 enable, bits 15:8 credit limit in beats (1 to 255). A port
       enabled with a limit of 0 has no credit and starts no frame
   * - 0x0040 + 4p
     - CREDITS[p]
     - RO
     - 0
     - Current credit count (bits 7:0)
   * - 0x0080
     - CREDIT_ERR
     - RW1C
     - 0
     - Bit p (bits 15:0) set by a credit return beyond port p's limit

8.8 Per-queue statistics
------------------------

The counters of regular queue q are at 0x8_0000 + 32q, as listed in the
following table. Express queues have no per-queue counters.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Width
     - Description
   * - +0x00, +0x04
     - ACCEPTED
     - 32
     - Frames admitted
   * - +0x08, +0x0C
     - DROPPED
     - 32
     - Frames dropped at steps 2 to 5
   * - +0x10, +0x14
     - TX_FRAMES
     - 32
     - Frames sent
   * - +0x18, +0x1C
     - TX_BYTES
     - 48
     - Bytes sent

Every statistic is read-only, starts at zero and wraps at its width. Reading a
low word captures the high word of the same counter, and reading any high word
returns the value captured by the latest low-word read, so a counter is read
consistently as low then high. A low-word read of a 32-bit counter captures
zero, so its high word then reads zero.
A frame is counted as sent when its last cell is read, and its bytes are its
frame length without OVERHEAD. Frames to an invalid queue count only in
DROP_COUNT. The port counters include express frames.

9. Resets and initialization
============================

After ``rst_n`` is released the core sweeps its RAM-held state (free lists,
queue state, counts, averages, deficits, buckets, statistics) to its reset
values, which takes at most 8,400 cycles. At its end the core raises
``s_axis_tready`` and sets its ready flag, which STATUS.ready shows after the
flag's synchronizer into the APB domain, so ``s_axis_tready`` can rise a few
cycles before a read of STATUS sees ready. Until STATUS.ready is set core
accesses get ``pslverr`` (section 8.1). While a reset is asserted the outputs
of its domain hold the values given in section 2.

A reset of the core domain alone returns the core and its configuration to
reset values and discards every buffered frame. The upstream and MAC side must
treat it as a link reset. A frame in progress on ingress must be restarted
from its SOP, and each port's MAC FIFO must be flushed before the port is
enabled again (section 5.2). An APB access that is in flight when the core
resets completes with ``pslverr``. SCRATCH keeps its value, because it is in
the APB domain.

A reset of the APB domain alone leaves the core, its configuration and its
traffic untouched, and clears SCRATCH. A core access in flight when
``presetn`` is asserted is either completed or dropped in the core, and never
repeated.

An access whose setup phase falls in the first cycle after either reset ends
completes. After an APB reset that cut off an access, the first core access
may wait for the cut-off access to finish in the core, so the bound of section
8.1 does not hold for it.

10. Concurrent operations
=========================

The outcome wherever two operations can meet on one state or resource is given
in the following table. Rules stated in an earlier section are referenced
rather than repeated.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Operations
     - Outcome
   * - Enqueue and pop of one queue in adjacent slots
     - The result of their issue order. A pop never returns a frame twice and
       an enqueued frame is never lost
   * - Release and admission decision on one pool, pair count, E[p] or queue
       count
     - Each is applied once. A decision may or may not see a release made in
       the window of section 4.1
   * - Release and beat or last-beat charge of one pool, pair count or queue
       count in one cycle
     - Both are applied
   * - Two express decisions for the last free entry of one port
     - Decisions are made one at a time, so the first reserves the entry and
       the second is dropped with reason 7
   * - Express entry reserved by a decision and freed by an express frame
       start of the same port in one cycle
     - Both are applied. A decision may or may not see an entry freed in its
       own slot
   * - Cell write and cell read of one buffer bank in one cycle
     - Never happens. The write goes to a bank that is not being read. When
       every free cell is in the bank being read, no cell is written in that
       cycle and ``s_axis_tready`` can fall (section 3.4)
   * - APB access to a RAM-held table or per-queue counter and traffic using
       the same RAM
     - Traffic goes first. The access takes a spare cycle of the RAM and
       completes within the bound of section 8.1
   * - Shaper refresh and charge of one bucket
     - Both are applied
   * - Scheduled charge and express charge of one port PIR bucket in one
       cycle
     - Both are applied
   * - Rate or burst write and refresh of its node
     - The register takes the value in one core cycle between the start of
       its APB access and its completion. The new value applies from the
       node's next refresh after that cycle, and the bucket is then clamped
       to the new burst
   * - OVERHEAD write and a charge of its port
     - The write takes effect in one core cycle between the start of its
       APB access and its completion. Charges before that cycle use the old
       value and later ones the new value
   * - Hardware update and APB read of one read-only register (statistic,
       counter, pool, pair, free-cell or credit count, bucket level) or of
       HEADROOM_HWM
     - The read returns the value before or after the update. A statistic
       read low word first is consistent (section 8.8)
   * - LFSR write and the step of a decision
     - The written value is stored and that step is lost. The decision uses
       the old or the new value
   * - HEADROOM_HWM write and a change of the pair's headroom count
     - The write clears the value, which follows the headroom count again
       from the next cycle. A read after the write returns at least the
       count at that time
   * - CREDIT_ERR write and a credit error of the same port in one cycle
     - The bit is set
   * - QCFG, LOSSLESS, SHARED_LIMIT, EXPRESS_LIMIT, XOFF_THRESH, HEADROOM,
       WRED or PORT_CTRL enable write and a decision
     - The write takes effect in one core cycle between the start of its
       APB access (``psel`` asserted) and its completion (``pready``).
       Decisions before that cycle use the old value and later ones the new
       value, so only frames whose SOP beat is accepted from 8 ``clk``
       cycles before the access starts until it completes can see either.
       LOSSLESS is further restricted by section 4.6
   * - XOFF_THRESH or XON_THRESH write and the state of its pair
     - The state is tested against the new value from the cycle in which
       the write takes effect, so the write alone can assert or release
       XOFF. ``pfc_xoff`` follows within 10 cycles of that cycle, the
       latency of section 4.5
   * - PORT_MAX_LEN or EXPRESS_MAX_LEN write and a frame being received
     - The write takes effect in one core cycle between the start of its
       APB access and its completion. The frame keeps the limit taken at its
       SOP beat. The express tests of its decision use the values of section
       4.7
   * - Topology, quantum or PRIO_MAP write under traffic
     - The write takes effect in one core cycle between the start of its
       APB access and its completion. Decisions in flight in that cycle
       (section 6.3) may use the old value, and descriptors already waiting
       stay in the FIFO of the priority they were given. No frame is lost or
       duplicated. A PORT_SITES write that moves a site with a decision in
       flight may lose that decision's deficit charge, or let a visit of the
       site overdraw its deficit by a second frame
   * - PRIO_MAP write while a queue of the changed index has frames waiting in
       a port's descriptor FIFO
     - Frames of that queue may leave out of order. Software changes PRIO_MAP
       only for queues without waiting frames
   * - ``pfc_pause`` change and frame start on one port
     - A change applies to every frame start whose first cell read is granted
       three or more cycles after the change, and may apply to earlier ones
   * - ``pfc_pause`` change and a scheduling decision of its port
     - The decision masks with the vector sampled when its port was picked,
       ORed with the current vector. A priority paused by the commit is not
       popped (section 6.4)
   * - Express frame and scheduled frame ready at one port's frame start
     - The express frame starts unless its cap bucket is negative (section
       5.3)
   * - ``credit_return`` and a beat read on one port in one cycle
     - Both are applied
   * - PORT_CTRL write that clears enable, and a frame start on its port
     - A frame whose first cell read is granted before the access completes
       may start, and then finishes (section 5.2). No frame starts after
       the access completes
   * - PORT_CTRL write that sets enable, and traffic
     - The credit count is loaded with the limit in the cycle of the write.
       A return in that cycle or before it is ignored
   * - PORT_CTRL write of a lower limit to an enabled port
     - The credit count is clamped to the new limit. CREDIT_ERR is set only
       by a return beyond the limit

11. Errors
==========

Every error is counted or flagged and none stops the block. The errors and the
sections that give their outcome are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Outcome
   * - Frame dropped at admission, reasons 1 to 10
     - DROP_COUNT by reason (section 4.1)
   * - Oversize frame, bad ``tkeep``
     - Frame cut or its bad beats kept, egress error bit set (sections 3.2
       and 3.3)
   * - Credit return beyond the limit
     - Count saturates, CREDIT_ERR bit set (section 5.2)
   * - Unmapped or read-only address, core access during reset or sweep
     - ``pslverr`` (section 8.1)
   * - Inconsistent site or service ranges
     - Scheduling order undefined. No cell is lost or duplicated, and every
       queued frame leaves once the configuration is consistent

12. Configuration rules
=======================

The following rules must hold for the scheduling policies to apply as stated.
Each port's site range must lie inside 0 to 255 and not overlap another port's,
and each site's service range likewise inside 0 to 1,023. A service's parent
must be the site whose range contains it. Ranges may be empty (first above
last). Queues of a service outside every range are never scheduled.
