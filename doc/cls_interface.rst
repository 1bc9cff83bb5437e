======================================
Classifier Interface Specification
======================================

1. Function
===========

The classifier is the first companion block of Bequia-TM. It sits between the
ingress MACs of up to 16 ports, merged onto one 512-bit AXI4-Stream, and the
ingress of Bequia-TM. For every frame it finds the service, the class and the
queue ID, detects PTP event messages, and polices the frame through two levels
of two-rate three-color markers (RFC 2698). It then sends the frame unchanged
with the ingress ``tuser`` of Bequia-TM, or drops it. Policing needs the frame
length and Bequia-TM reads ``tuser`` at SOP, so a frame is stored whole before
it is decided.

The block has two clock domains. The core domain (``clk``, 360 MHz) holds the
datapath, the tables and the configuration. The APB domain (``pclk``, up to
100 MHz, asynchronous to ``clk``) holds only the APB slave. The register bridge
between them needs ``pclk`` below two thirds of the ``clk`` frequency. Each
domain has its own active-low asynchronous reset.

In this document a slot is two core cycles and a cycle is a core cycle
(2.778 ns). The block accepts one beat and sends one beat per cycle, and
decides at most one frame per slot.

The block is built in the two configurations given in the following table.
Tests of the reduced configuration use the same rules with its sizes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Quantity
     - Symbol
     - Full
     - Reduced
   * - Ingress ports
     - ports
     - 16
     - 4
   * - Services
     - services
     - 1,024
     - 16
   * - Class policers (8 per service)
     - policers
     - 8,192
     - 128
   * - Flow table sets of four ways
     - sets
     - 1,024
     - 16
   * - Policer profiles
     - profiles
     - 256
     - 8
   * - CoS maps
     - maps
     - 16
     - 4
   * - Frame buffer in 64-byte beats
     - buffer_beats
     - 256
     - 64
   * - Frame records
     - records
     - 128
     - 16
   * - Maximum frame length in bytes
     - max_frame_bytes
     - 9,216
     - 2,048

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
     - Ingress beat accepted when high with ``s_axis_tvalid`` (section 3.3)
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
     - 85
     - ``clk``
     - ``rst_n``
     - {error 1, timestamp 80, port 4} (section 3.1)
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
   * - ``m_axis_tuser``
     - out
     - 103
     - ``clk``
     - ``rst_n``, 0
     - Ingress ``tuser`` of Bequia-TM (section 4.9)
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

3. Frame path and classification
================================

3.1 Ingress
-----------

A frame is a run of beats that ends with ``s_axis_tlast``. Frames are never
interleaved, so the first beat accepted after the post-reset sweep or after a
last beat is a start of frame (SOP). Byte 64j + k of a frame is byte k of its
beat j, in ``s_axis_tdata`` bits 8k+7:8k. The fields of ``s_axis_tuser`` are
given in the following table, most significant first.

.. list-table::
   :header-rows: 1
   :widths: 12 15 15 58

   * - Bits
     - Field
     - Read on
     - Meaning
   * - 84
     - error
     - Last beat
     - MAC or FCS error
   * - 83:4
     - timestamp
     - SOP
     - Ingress timestamp, carried unchanged to egress
   * - 3:0
     - port
     - SOP
     - Ingress port

The port is carried whole in the lookup key and in the egress ``tuser``. The
per-port tables and counters are indexed by its low log2(ports) bits, which
matters only in the reduced configuration.

3.2 Length and errors
---------------------

Every beat except the last must have ``s_axis_tkeep`` all ones, and the last
beat must have a non-zero ``tkeep`` that is contiguous from byte 0. A frame
that breaks this rule is a keep error. The length of a frame of N beats is
L = 64 x (N - 1) + popcount(``tkeep`` of the last beat). For a frame that keeps
the rule, L is its number of bytes.

A frame is too long when L is above max_frame_bytes. Its beats after the first
ceil(max_frame_bytes / 64) (144 at full size) are accepted and not written. A
runt has L below 14. A frame whose last beat has the ``tuser`` error bit set
is in error. These four conditions drop the frame without policing (section
4.8).

3.3 Flow control and buffer
---------------------------

Accepted beats are written into a frame buffer of buffer_beats beats, and
each frame holds a record from its SOP. Egress frees each beat of a kept frame
as it reads it, every beat of a dropped frame at once, and the frame's record
with its last beat. Egress reads at most three beats ahead of ``m_axis``, so
while ``m_axis_tready`` is low the beats and records of the frames in those
three beats are already free. Only the record is taken at SOP, and no buffer
space is reserved. A frame that has started
always completes, because the frames ahead of it are whole and will be
decided and leave, and the buffer holds a frame of maximum length.

After the post-reset sweep, ``s_axis_tready`` is low in a cycle when any of the
following holds, and high otherwise:

- the buffer has no free beat and the beat offered would be written (the
  beats of a too-long frame past its limit are accepted without space);
- all records are held by frames and the beat offered is a SOP (a frame being
  received already holds its record, so its later beats never wait for one);
- a last beat was accepted in the previous cycle and the beat offered is also
  a last beat (a frame of one beat).

The last condition holds frames of one beat to one per slot, so the last beats
of two frames are accepted at least two cycles apart. ``s_axis_tready`` is low
while ``rst_n`` is asserted and during the post-reset sweep (section 6).

With ``m_axis_tready`` high, ``s_axis_tready`` does not hold back a 100 Gb/s
stream of any frame size (148.8 M frames/s of 64 bytes, and 65, 1,518, 9,216
bytes and mixtures, with 9,216-byte frames among 64-byte ones). The only beat
that waits is a frame of one beat offered right after a last beat, and it waits
exactly one cycle. Frames of 64 bytes or more end at most once every 2.42
cycles at 100 Gb/s on average, so the pacing delays such a frame without
lowering the rate, and no beat waits more than one cycle.

3.4 Policing time
-----------------

The core counts cycles in a 20-bit counter that starts at 0 when ``rst_n`` is
released and wraps. A frame's policing time t is the count in the cycle in
which its last beat is accepted. The fills of the frame's policers use t
(section 4.2), so the colors of a run of frames depend only on the cycles of
their last beats. A testbench can count cycles from any origin, because only
differences of policing times matter.

3.5 Parsing
-----------

The parser reads the first n = min(L, 128) bytes of a frame. A field is
present when all the bytes that it needs lie below offset n, and otherwise it
is absent.

The type at offset 12 opens an outer tag when it is 0x8100, 0x88A8 or 0x9100
and bytes 12 to 15 are present. The tag control information at bytes 14 and
15 gives the outer PCP (bits 15:13), DEI (bit 12) and VID (bits 11:0). The next
type is then at offset 16, and it opens an inner tag (bytes 16 to 19, VID in
bits 11:0 of bytes 18 and 19) by the same test. Any of the three TPIDs is
accepted in either position. The next type after the tags is the EtherType,
at offset T (12, 16 or 20). A third tag is not parsed, so its TPID is taken
as an EtherType that matches nothing. The EtherType is present when bytes T
and T + 1 are present, and the L3 header starts at H = T + 2.

The flags that the parser sets are given in the following table. A flag is set
only when its condition holds and all the bytes that it names are present.

.. list-table::
   :header-rows: 1
   :widths: 12 18 45 25

   * - Flag
     - EtherType
     - Further condition
     - Bytes needed
   * - ipv4
     - 0x0800
     - Byte H bits 7:4 (version) equal 4 and bits 3:0 (IHL) at least 5
     - H, H + 1
   * - ipv6
     - 0x86DD
     - Byte H bits 7:4 (version) equal 6
     - H, H + 1
   * - mpls
     - 0x8847, 0x8848
     - None
     - H to H + 3
   * - ptp
     - 0x88F7
     - None (PTP header at P = H)
     - H
   * - ptp
     - 0x0800
     - ipv4 set, protocol (byte H + 9) is 17, MF (byte H + 6 bit 5) is 0,
       fragment offset (byte H + 6 bits 4:0 and byte H + 7) is 0, and the UDP
       destination port (bytes U + 2 and U + 3, U = H + 4 x IHL) is 319 or 320.
       The PTP header starts at P = U + 8
     - H + 6, H + 7, H + 9, U + 2, U + 3, P
   * - ptp
     - 0x86DD
     - ipv6 set, next header (byte H + 6) is 17, and the UDP destination port
       (bytes U + 2 and U + 3, U = H + 40) is 319 or 320. The PTP header starts
       at P = U + 8
     - H + 6, U + 2, U + 3, P

The fields read under the flags are given in the following table. Multi-byte
fields are in network order (the lower offset holds the more significant
byte).

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Valid when
     - Value
   * - DSCP
     - ipv4 or ipv6
     - IPv4: byte H + 1 bits 7:2. IPv6: bits 7:2 of the traffic class, that is
       {byte H bits 3:0, byte H + 1 bits 7:6}
   * - MPLS TC
     - mpls
     - Bits 11:9 of the top label stack entry, that is byte H + 2 bits 3:1
   * - PTP type
     - ptp
     - Byte P bits 3:0

A frame is IP when ipv4 or ipv6 is set. An absent tag gives VID 0 to the key.

3.6 Lookup key and hash
-----------------------

Each ingress port has a key mode in PORT_CTRL (section 5.3). The 30-bit lookup
key is made as given in the following table. Mode 3 acts as mode 2 in all
respects, including the mode bits of the key.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Value
   * - 29:28
     - mode
     - Key mode of the port (3 taken as 2)
   * - 27:24
     - port
     - Ingress port
   * - 23:12
     - outer VID
     - Outer VID in modes 1 and 2, else 0
   * - 11:0
     - inner VID
     - Inner VID in mode 2, else 0

The set of a key is its CRC-10 with generator x^10 + x^9 + x^5 + x^4 + x + 1
(0x233), register initialized to zero, key bits fed most significant first
(bit 29 first), no reflection and no final XOR. In the reduced configuration
the set is the low log2(sets) bits of the CRC. Each set bit is the XOR of the
key bits given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 10 15 75

   * - Set bit
     - Key mask
     - Key bits XORed
   * - 9
     - 0x2CC5_C10F
     - 29, 27, 26, 23, 22, 18, 16, 15, 14, 8, 3, 2, 1, 0
   * - 8
     - 0x1AA7_2188
     - 28, 27, 25, 23, 21, 18, 17, 16, 13, 8, 7, 3
   * - 7
     - 0x0D53_90C4
     - 27, 26, 24, 22, 20, 17, 16, 15, 12, 7, 6, 2
   * - 6
     - 0x06A9_C862
     - 26, 25, 23, 21, 19, 16, 15, 14, 11, 6, 5, 1
   * - 5
     - 0x0354_E431
     - 25, 24, 22, 20, 18, 15, 14, 13, 10, 5, 4, 0
   * - 4
     - 0x0D6F_B317
     - 27, 26, 24, 22, 21, 19, 18, 17, 16, 15, 13, 12, 9, 8, 4, 2, 1, 0
   * - 3
     - 0x2A72_1884
     - 29, 27, 25, 22, 21, 20, 17, 12, 11, 7, 2
   * - 2
     - 0x1539_0C42
     - 28, 26, 24, 21, 20, 19, 16, 11, 10, 6, 1
   * - 1
     - 0x2A9C_8621
     - 29, 27, 25, 23, 20, 19, 18, 15, 10, 9, 5, 0
   * - 0
     - 0x198B_821F
     - 28, 27, 24, 23, 19, 17, 16, 15, 9, 4, 3, 2, 1, 0

3.7 Flow table
--------------

The flow table holds sets x 4 entries. Entry e = 4 x set + way holds a valid
bit, a 30-bit key and a service. A lookup reads the four ways of the key's set
at once. The lowest-numbered valid way whose key equals the frame's key is a
hit and gives the service. On a miss the frame takes the port's
default_service, or it is dropped (reason MISS) when the port's miss_drop is
set.

Software writes an entry whole: FLOW_SERVICE stages a service, and a write of
FLOW_KEY[e] then stores the valid bit, the key and the staged service into
entry e at once. A lookup therefore sees an entry wholly old or wholly new.
An entry is moved by writing its new place first and clearing the old one.

3.8 Service record
------------------

Each service has the 32-bit record SERVICE[s], whose fields are given in the
following table. A frame whose service is disabled is dropped (reason
SERVICE).

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Meaning
   * - 0
     - enable
     - Frames of a disabled service are dropped
   * - 2:1
     - trust
     - 0 default, 1 PCP, 2 DSCP, 3 MPLS TC (section 3.9)
   * - 6:3
     - cos_map
     - CoS map used by the service
   * - 7
     - color_aware
     - The initial color takes part in the final color (section 4.4)
   * - 8
     - red_drop
     - 1 drops red frames (reason RED), 0 sends them marked red
   * - 11:9
     - default_class
     - Class when the trusted field is absent or trust is 0
   * - 15:12
     - express_port
     - Egress port of the service's express frames
   * - 31:16
     - ptp_mask
     - Bit k set sends PTP messages of type k to the express queue

3.9 Trust and CoS maps
----------------------

A CoS map has 128 entries of 5 bits, each giving a class (bits 2:0) and an
initial color (bits 4:3, 0 green, 1 yellow, 2 red, 3 taken as red). The service
uses map cos_map. The entries that each field reads are given in the following
table. Entries 88 to 127 are never read by a lookup.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Field
     - Entries
     - Index
   * - Outer PCP and DEI
     - 0 to 15
     - 2 x PCP + DEI
   * - DSCP
     - 16 to 79
     - 16 + DSCP
   * - MPLS TC
     - 80 to 87
     - 80 + TC

The class and initial color of a frame follow from the service's trust mode
as given in the following table. Each mode falls back to the next column to
its right when its own field is absent.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Trust
     - MPLS TC
     - DSCP
     - PCP and DEI
     - Default
   * - 0 default
     -
     -
     -
     - default_class, green
   * - 1 PCP
     -
     -
     - Outer tag: map[2 x PCP + DEI]
     - default_class, green
   * - 2 DSCP
     -
     - IP: map[16 + DSCP]
     - Outer tag: map[2 x PCP + DEI]
     - default_class, green
   * - 3 MPLS TC
     - mpls: map[80 + TC]
     - IP: map[16 + DSCP]
     - Outer tag: map[2 x PCP + DEI]
     - default_class, green

3.10 PFC priority
-----------------

The priority reported to Bequia-TM is the priority that the link partner of
the ingress port pauses. It follows a rule of the port alone, so that no
service can place frames on a lossless priority that the partner does not
stop. The rule is given in the following table. The CoS map gives the class
and the color, and never the priority.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - PORT_CTRL.pfc_dscp
     - Frame
     - Priority
   * - 0
     - Outer tag
     - Outer PCP
   * - 0
     - No outer tag
     - default_prio of the port
   * - 1
     - IP
     - PORT_DSCP entry of the port for the frame's DSCP
   * - 1
     - Not IP
     - default_prio of the port

3.11 Queue ID and express
-------------------------

The queue ID of a frame is 8 x service + class, and class policer q is the
policer of queue q. A frame goes express when ptp is set and bit (PTP type) of
its service's ptp_mask is set. An express frame takes queue ID
8 x services + express_port (8,192 + p at full size) and color green, and it is
not policed. It still needs a service that is found or taken by default and
enabled. Its priority follows section 3.10. The express_port field is used
whole in both configurations, because it names an egress port of Bequia-TM
and no table of the classifier.

4. Policing and egress
======================

4.1 Policers and profiles
-------------------------

A frame that is not dropped before policing and does not go express meets two
policers: class policer 8 x service + class and service policer service. Each
policer holds a committed bucket C and a peak bucket P, a stamp and a profile
index. A bucket holds tokens of 47 bits, which are bytes with 26 fraction bits.
The stamp is a 20-bit cycle count.

A profile holds the values given in the following table. Software should keep
PIR at or above CIR and PBS at or above CBS, as RFC 2698 requires. Other values
are not checked, and the arithmetic below applies to them as written.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Field
     - Width
     - Meaning
   * - CIR
     - 32
     - Committed rate in bytes per cycle x 2^26. 64 kb/s is 1,491 and
       100 Gb/s is 2,330,168,889, as in the shaper of Bequia-TM
   * - PIR
     - 32
     - Peak rate, same format
   * - CBS
     - 21
     - Committed burst in bytes, 64 to 1,048,576 in use
   * - PBS
     - 21
     - Peak burst in bytes, same range
   * - adjust
     - 8
     - Signed bytes added to the frame length for counting

Profile 0 acts as a profile with all fields zero, whatever its registers hold,
and its level passes all frames green. A level whose policer names
profile 0 is untouched by frames, and its buckets read zero.

4.2 Fill
--------

A level with profile f is filled at time t (a policing time, or a sweep bound
of section 4.6) as follows, in exact integer arithmetic. e is computed modulo
2^20, and an e of 2^19 or more is taken as 0, which the sweep prevents::

   e  = (t - stamp) mod 2^20
   C' = min(CBS[f] x 2^26, C + CIR[f] x e)
   P' = min(PBS[f] x 2^26, P + PIR[f] x e)
   stamp = t

A profile written since the policer's last fill takes effect at the fill: the
whole interval since the stamp is filled at the new rates, and the buckets are
clamped to the new bursts. Because tokens keep all fraction bits, filling from s
to t1 and then from t1 to t2 gives the same result as the fill from s to t2
when the profile is unchanged.

4.3 Color of a level
--------------------

The counted length of a frame at a level with profile f is
B = min(max(L + adjust[f], 0), 16383). The two levels of one frame can thus
count different lengths. After the fill, the level's color is red when
P' < B x 2^26, yellow when P' >= B x 2^26 and C' < B x 2^26, and green
otherwise. A level with profile 0 is green.

4.4 Final color and charging
----------------------------

The final color is the worst of the class level's color, the service level's
color and, when the service is color_aware, the initial color of section 3.9
(with 3 taken as red), in the order green < yellow < red.

Both levels are charged by the final color with their own B, as given in the
following table. A level with profile 0 is neither filled nor charged. A
bucket never goes negative, because a level is charged only for a final color
at least as bad as its own.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Final color
     - C
     - P
   * - Green
     - C' - B x 2^26
     - P' - B x 2^26
   * - Yellow
     - C'
     - P' - B x 2^26
   * - Red
     - C'
     - P'

A class's committed tokens are therefore never spent on a frame that its
service marks down. A red frame of a red_drop service is dropped (reason RED)
after the fill, which charges nothing. Any other red frame is sent with color
red.

4.5 Frames in a row
-------------------

Frames are policed one at a time in arrival order. A frame that meets the same
class or service policer as the frame policed in the slot before it sees that
frame's result, so the outcome of any run of frames is that of policing them
one after the other.

4.6 Sweep and stamp width
-------------------------

One slot in every 16 is a sweep slot, at a fixed phase from the end of the
post-reset sweep, and carries no decision. It fills class policer i and service
policer j to the sweep bound, and i and j then step through their tables and
wrap. The sweep bound is the policing time of the oldest frame whose last beat
has been accepted and that has not been policed. It is the current count less
13 when no such frame exists. A sweep fill of an unchanged profile leaves all
later colors and levels as they would have been without it (section 4.2).

The bound never passes the policing time of a frame that is not yet policed,
and does not fall below a stamp already written, so e is not negative. At
full size each class policer is filled at least every 16 x 2 x 8,192 =
262,144 cycles and each service policer every 32,768 cycles. The bound lags the
count by less than 300 cycles, the longest wait of a frame between its last
beat and its policing. Each e therefore stays below 262,444, inside the
2^19 = 524,288 cycles that a 20-bit stamp resolves.

With one slot in 16 taken by the sweep, the policer decides at least
168.75 M frames/s against the 148.8 M frames/s of 64-byte frames at 100 Gb/s.

4.7 Policer writes
------------------

A write of SPOLICER or CPOLICER (section 5.4) sets the policer's profile, fills
both buckets to that profile's bursts (CBS x 2^26 and PBS x 2^26, or zero for
profile 0), and stamps it with the sweep bound. The next frame on it therefore
finds both buckets full as long as the profile is not rewritten in between.

4.8 Drop reasons
----------------

Each frame accepted on ``s_axis`` gets one decision, in arrival order. The
drop reasons are given in the following table in order of precedence. A frame
that meets several is dropped and counted for the first of them. Frames
dropped for reasons 1 to 6 touch no policer and are not counted in the
service counters.

.. list-table::
   :header-rows: 1
   :widths: 8 14 58 20

   * - Code
     - Name
     - Condition
     - Policed
   * - 0
     - KEPT
     - None of the below
     - Unless express
   * - 1
     - ERROR
     - ``tuser`` error bit on the last beat
     - No
   * - 2
     - LONG
     - L above max_frame_bytes (section 3.2)
     - No
   * - 3
     - KEEP
     - ``tkeep`` rule broken (section 3.2)
     - No
   * - 4
     - RUNT
     - L below 14
     - No
   * - 5
     - MISS
     - Flow table miss on a port with miss_drop set
     - No
   * - 6
     - SERVICE
     - Service disabled
     - No
   * - 7
     - RED
     - Final color red on a red_drop service
     - Yes

4.9 Egress
----------

Decisions wait for egress in a queue as deep as the records, so policing never
waits on ``m_axis``. Kept frames leave on ``m_axis`` in arrival order, each
with the beats and bytes it had on ``s_axis`` and ``m_axis_tlast`` on its last
beat. Dropped frames do not appear. ``m_axis_tkeep`` is all ones except on the
last beat, whose bits L - 64 x (N - 1) - 1 down to 0 are set. The data of
bytes whose ``tkeep`` bit is clear is undefined. ``m_axis_tuser`` holds one
value on all beats of a frame, with the fields given in the following table,
most significant first. It is the ingress ``tuser`` of Bequia-TM.

.. list-table::
   :header-rows: 1
   :widths: 12 15 73

   * - Bits
     - Field
     - Value
   * - 102:23
     - timestamp
     - The frame's ``s_axis`` timestamp, bit for bit
   * - 22:21
     - color
     - Final color: 0 green, 1 yellow, 2 red. Express frames are green, and 3
       is never sent
   * - 20:18
     - prio
     - PFC priority (section 3.10)
   * - 17:14
     - port
     - Ingress port
   * - 13:0
     - qid
     - Queue ID (section 3.11)

The AXI4-Stream rules hold under any ``m_axis_tready`` pattern: once
``m_axis_tvalid`` is high, it and the other ``m_axis`` outputs hold until the
beat is accepted. While the next frame's decision is present and
``m_axis_tready`` is high, its first beat follows the last beat of the frame
before it with no idle cycle, and skipping a dropped frame costs at most one
cycle.

4.10 Latency and worst-case delay
---------------------------------

A frame's decision is made at most 28 cycles after its last beat is accepted
when no other frame waits ahead of it in the policer, and always before its
first beat is presented on ``m_axis``. From the cycle in which its last beat is
accepted to the cycle in which its first beat is presented on ``m_axis`` takes
at most 32 cycles (88.9 ns), when ``m_axis_tready`` is high and the frames
ahead of it have left.

The worst-case delay D runs from the cycle in which a frame's first beat is
offered on ``s_axis`` to the cycle in which that frame's first beat is
presented on ``m_axis``, with ``m_axis_tready`` high from the offer on and the
frame's beats offered back to back. Any later beat of the frame waits less. D
is the larger of two paths, whose terms use the symbols of the following
table.

.. list-table::
   :header-rows: 1
   :widths: 12 58 15 15

   * - Symbol
     - Meaning
     - Full
     - Small
   * - N
     - Beats of the frame buffer (buffer_beats)
     - 256
     - 64
   * - M
     - Most beats written for one frame
     - 144
     - 32
   * - T
     - Bound from a last beat to its decision
     - 28
     - 28
   * - H
     - min(M, N - records + 1), the most beats the oldest frame can still
       hold when every record is taken
     - 129
     - 32

The two paths are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Path
     - Cycles
     - Full
     - Small
   * - Beats ahead: three beats read ahead by egress and a full buffer, sent
       at one beat a cycle (a dropped frame ahead costs one cycle)
     - N + 3
     - 259
     - 67
   * - Own beats: a wait for a record while the oldest frame drains, the
       frame's own beats, its decision and egress
     - H + M + T + 4
     - 305
     - 96
   * - D
     -
     - 305 (847.2 ns)
     - 96 (266.7 ns)

With ``m_axis_tready`` high the buffer never holds more than M + T + 1 beats
(173 of 256 at full size), so it never fills, and a beat held behind a full
buffer after ``m_axis_tready`` rises waits at most 3 cycles. D is under 1 us.
It holds while the policer keeps up with arrivals, that is while every frame
is decided within T cycles of its last beat, which is the case for any stream
in which at most 15 frames end in any 16 consecutive slots. Frames that end
faster (up to one a slot, possible only in bursts above the 100 Gb/s line
rate) leave the policer one slot behind for every 16 of them, and each cycle
by which a decision comes later than T adds at most one cycle to D. An integrator adds D to the upstream
response that Bequia-TM is configured for on lossless classes (section 8).

5. Registers
============

5.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. Bits 19:16 of
``paddr`` select a window. Reserved bits read zero and ignore writes. A field
that names a table entry (a service, a CoS map or a profile) keeps
log2(entries) bits, so in the reduced configuration its upper bits are
reserved.

ID, STATUS and SCRATCH are in the APB domain and answer at once, even while the
core is in reset. The other registers are in the core domain. A core access
crosses to the core, one at a time, and completes within 8 ``pclk`` cycles
plus 96 ``clk`` cycles, even under full traffic. An access to a table takes a
cycle that traffic leaves free.

``pslverr`` is set for an unmapped address, an address whose bits 1:0 are not
zero, a write to a read-only register, and any core access while the core is
in reset or in its post-reset sweep (STATUS.ready clear). Entries beyond the
size of a table are unmapped. A write that gets ``pslverr`` changes nothing,
and a read that gets it returns zero.

Tables wider than one word are written through staging registers in the core.
A write of a staging register (FLOW_SERVICE, PROF_CIR, PROF_PIR, PROF_CBS)
changes no table. There is one staging register of each name, whatever entry
the write addresses, and it keeps its value after a commit. The commit write
(FLOW_KEY, PROF_PBS) stores the staging registers and its own data into the
entry it addresses, in one table write. A read of any word of an entry returns
the entry's live field, never a staged value.

A write to a core register or table takes effect in one core cycle between
the start of its APB access (``psel`` asserted) and its completion
(``pready``). Section 7 gives what traffic sees of it.

5.2 Global window
-----------------

The global window is at 0x0_0000, as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 16 14 14 38

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x4251_4301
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
   * - 0x0100 + 64p + 4k
     - PORT_COUNT[p][k]
     - RO, write clears
     - 0
     - Frame counter k of ingress port p (section 5.6)

The fields of ID are given in the following table. Software identifies the
block by the block field alone, because the revision is raised with each
release. The block has not been released.

.. list-table::
   :header-rows: 1
   :widths: 12 18 20 50

   * - Bits
     - Field
     - Value
     - Description
   * - 31:8
     - block
     - 0x42_5143
     - Block identifier, the ASCII characters ``BQC``
   * - 7:4
     - major
     - 0
     - Major revision
   * - 3:0
     - minor
     - 1
     - Minor revision

The port counters are given in the following table. Offsets k from 9 to 15 are
unmapped.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - k
     - Name
     - Frames counted
   * - 0
     - RX_FRAMES
     - Every decided frame
   * - 1
     - KEPT
     - Frames sent on ``m_axis``, express frames included
   * - 1 + r
     - DROP[r]
     - Frames dropped for reason r, 1 to 7 (section 4.8)

5.3 Lookup window
-----------------

The lookup window is at 0x1_0000, as listed in the following table. Entry e of
the flow table is 4 x set + way.

.. list-table::
   :header-rows: 1
   :widths: 22 18 8 8 44

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000 + 4p
     - PORT_CTRL[p]
     - RW
     - 0
     - Lookup and priority control of ingress port p
   * - 0x0400 + 32p + 4k
     - PORT_DSCP[p][k]
     - RW
     - 0
     - Bits 4i+2:4i give the PFC priority of DSCP 8k + i on port p, for i
       from 0 to 7
   * - 0x2000 + 512m + 4i
     - COS[m][i]
     - RW
     - 0
     - Entry i of CoS map m: bits 2:0 class, bits 4:3 color
   * - 0x6000 + 4s
     - SERVICE[s]
     - RW
     - 0
     - Service record (section 3.8)
   * - 0x8000 + 8e
     - FLOW_SERVICE[e]
     - RW
     - 0
     - Bits 9:0 service. A write stages the service, and a read returns the
       service held in entry e
   * - 0x8004 + 8e
     - FLOW_KEY[e]
     - RW
     - 0
     - Bit 31 valid, bits 29:0 key. A write stores valid, key and the staged
       service into entry e

The fields of PORT_CTRL are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - key_mode
     - 0 port, 1 port and outer VID, 2 port, outer and inner VID, 3 as 2
   * - 2
     - miss_drop
     - A flow table miss drops the frame instead of taking default_service
   * - 3
     - pfc_dscp
     - The PFC priority of IP frames comes from PORT_DSCP (section 3.10)
   * - 6:4
     - default_prio
     - PFC priority of frames that the rule does not cover
   * - 25:16
     - default_service
     - Service of a flow table miss

5.4 Police window
-----------------

The police window is at 0x2_0000, as listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 8 40

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000 + 16n
     - PROF_CIR[n]
     - RW, staged
     - 0
     - CIR of profile n (bits 31:0)
   * - 0x0004 + 16n
     - PROF_PIR[n]
     - RW, staged
     - 0
     - PIR of profile n (bits 31:0)
   * - 0x0008 + 16n
     - PROF_CBS[n]
     - RW, staged
     - 0
     - CBS of profile n (bits 20:0)
   * - 0x000C + 16n
     - PROF_PBS[n]
     - RW
     - 0
     - Bits 20:0 PBS, bits 31:24 adjust (signed). A write stores the staged
       CIR, PIR and CBS and its own PBS and adjust into profile n
   * - 0x2000
     - LEVEL_C
     - RO
     - 0
     - C bucket of the policer last read through SPOLICER or CPOLICER, in
       whole bytes (bits 20:0)
   * - 0x2004
     - LEVEL_P
     - RO
     - 0
     - P bucket of that policer, in whole bytes (bits 20:0)
   * - 0x4000 + 4s
     - SPOLICER[s]
     - RW
     - 0
     - Bits 7:0 profile of service policer s. A write fills both buckets
       (section 4.7)
   * - 0x8000 + 4q
     - CPOLICER[q]
     - RW
     - 0
     - Bits 7:0 profile of class policer q. A write fills both buckets

A read of SPOLICER or CPOLICER returns the profile and captures the policer's
two buckets into LEVEL_C and LEVEL_P, as they were left by the policer's
latest frame, sweep fill or write (the integer part of the tokens). A level is
not filled up to the time of the read, so after a sweep fill it can be above
what the frames alone would leave.

5.5 Service counter window
--------------------------

The counters of service s are at 0x3_0000 + 64s, as listed in the following
table. Offsets not listed are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 20 22 10 48

   * - Offset
     - Name
     - Width
     - Counted
   * - +0x00
     - GREEN_FRAMES
     - 32
     - Green frames
   * - +0x04
     - YELLOW_FRAMES
     - 32
     - Yellow frames
   * - +0x08
     - RED_FRAMES
     - 32
     - Red frames, those dropped for reason RED included
   * - +0x10, +0x14
     - GREEN_BYTES
     - 48
     - Bytes of green frames
   * - +0x18, +0x1C
     - YELLOW_BYTES
     - 48
     - Bytes of yellow frames
   * - +0x20, +0x24
     - RED_BYTES
     - 48
     - Bytes of red frames

5.6 Counters
------------

The service counters count each policed frame of the service by its final
color, and each express frame of the service as green. Their bytes are the
frame length L, without adjust. The port counters count each decided frame of
the port once in RX_FRAMES and once in KEPT or in the DROP counter of its
reason.

A counter starts at zero and wraps at its width. A byte counter is read as
a low word (bits 31:0) and a high word (bits 47:32 in bits 15:0). Reading a
counter's low word, or a 32-bit counter, captures the counter's high word
(zero for a 32-bit counter), and reading any high word returns the latest
capture, so a counter is read consistently low word first.

A write of any value to a port counter, or to the low word of a service
counter, clears that counter (both words of a byte counter). A write to a high
word is a write to a read-only register.

6. Resets and initialization
============================

After ``rst_n`` is released the core sweeps its tables to their reset values:
configuration registers, table entries, staging registers and counters to
zero, and policers to profile 0 with empty buckets and stamp 0. The sweep
takes at most 2 x policers + 256 cycles (16,640 at full size). At its end the
core raises ``s_axis_tready`` and its ready flag, which STATUS.ready shows
after the flag's synchronizer into the APB domain, so ``s_axis_tready`` can
rise a few cycles before a read of STATUS sees ready. Until STATUS.ready is set
core accesses get ``pslverr``. While a reset is asserted the outputs of its
domain hold the values given in section 2.

A reset of the core domain alone returns the core and its configuration to
reset values and loses all frames in the buffer, including a frame cut part
way on ``m_axis``. That frame's remaining beats are not sent, and the first
beat after the reset is the first beat of a new frame, so a receiver that is
not reset with the classifier would join the two frames. For this reason the
classifier's core reset must be asserted together with the core reset of
Bequia-TM when the two are joined (section 8), and the cut frame is then lost
in both. A frame in progress on ``s_axis`` must be restarted from its SOP, as
after a link reset. An APB access in flight when the core resets completes with
``pslverr``. SCRATCH keeps its value, because it is in the APB domain.

A reset of the APB domain alone leaves the core, its configuration and its
traffic untouched, and clears SCRATCH. A core access in flight when
``presetn`` is asserted is either completed or dropped in the core, and never
repeated.

An access whose setup phase falls in the first cycle after either reset ends
completes. It gets ``pslverr`` when it is a core access and the core is not
ready. After an APB reset that cut off an access, the first core access may
wait for the cut-off access to finish in the core, so the bound of section 5.1
does not hold for it.

7. Concurrent operations
========================

The outcome wherever two operations can meet on one entry or resource is given
in the following table. A frame uses the lookup tables (PORT_CTRL, PORT_DSCP,
COS, SERVICE and the flow table) in the 13 cycles after its last beat is
accepted, and its policers and their profiles at its decision (section 4.10).
A write takes effect as stated in section 5.1.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Operations
     - Outcome
   * - Write of PORT_CTRL, PORT_DSCP, COS, SERVICE or FLOW_KEY and a frame
       that uses the entry
     - A write whose access completed before the frame's last beat is
       accepted is seen by the frame. One whose access started more than 13
       cycles after that beat is not. In between the frame sees either. Each
       entry is seen whole, and a frame may see one table's entry new and
       another's old
   * - FLOW_KEY write and a lookup of the same set
     - The lookup reads the set in one read and the write changes one entry
       in one write, so the lookup sees that entry wholly old or wholly new
       and the other ways unchanged
   * - PROF_PBS write and a frame on a policer that uses the profile
     - A write whose access completed before the frame's last beat is
       accepted is seen. One whose access started after the frame's decision
       is not. In between either. Each level reads its profile whole
   * - PROF_PBS write that changes a rate or a burst, and the policers that
       use the profile
     - Each policer takes the new profile at its next fill (section 4.2),
       which can be a sweep fill. The interval before its last fill ahead of
       the write is filled at the old values. That last fill is the policer's
       previous frame or write, or a sweep fill up to 262,144 cycles (class)
       or 32,768 cycles (service) old at full size. The first frame after
       the write thus sees the old values applied up to a point between the
       policer's previous frame and the write, and the new values after it
   * - SPOLICER or CPOLICER write and a frame on that policer
     - Seen and not seen as for a profile write. The two are applied one
       after the other: either the frame finds the refilled buckets, or the
       write refills the buckets after the frame's charge
   * - Sweep fill and a frame or write on the same policer
     - Both are applied, one after the other. A sweep fill changes no later
       color or level while the profile is unchanged (section 4.6)
   * - Two frames on one policer in consecutive slots
     - As if policed one after the other (section 4.5)
   * - Counter clear and an increment of the same counter
     - Ordered through the counter's read-modify-write. The increment of a
       frame decided at least 32 cycles before the clear's access started is
       cleared. The increment of a frame decided after the access completed
       counts. In between either
   * - Counter read and an increment of the same counter
     - The read returns the value before or after the increment. A byte
       counter read low word first is consistent (section 5.6)
   * - APB access to a table or counter and traffic on the same memory
     - Traffic goes first. The access takes a free cycle and completes within
       the bound of section 5.1
   * - Staging write and traffic
     - No effect until the commit write
   * - Egress freeing a frame and a beat written in the same cycle
     - Both are applied

8. Joining Bequia-TM
====================

The classifier's ``m_axis`` connects to the ``s_axis`` of Bequia-TM signal for
signal: ``tvalid``, ``tready``, ``tdata``, ``tkeep``, ``tlast`` and the 103-bit
``tuser``, whose format is Bequia-TM's own. Both blocks run on one core clock,
and both ``rst_n`` inputs are driven by one reset, so that a core reset cuts
no frame in one block only (section 6). Each block has its own APB slave,
decoded by the system bus. Only the full-size classifier matches Bequia-TM's
1,024 services, and with it the express queue IDs 8,192 + p name Bequia-TM's
express queues.

The priority in ``tuser`` is the PFC priority of the ingress port (section
3.10), so Bequia-TM's lossless classes and its ``pfc_xoff`` bits name the
priorities that the link partners pause. Each port's rule must match the PFC
mapping of its partner: PCP, or DSCP through PORT_DSCP.

The classifier holds frames for up to D = 305 cycles (847.2 ns, section 4.10)
before Bequia-TM sees their SOP. The upstream response for which Bequia-TM's
headroom reserves are sized must therefore be the partner's own response plus
D. Within the 4 us for which Bequia-TM's headroom is sized, the partner's own
response can then be up to 3.02 us.
