======================================
Classifier Microarchitecture
======================================

1. Units and timing
===================

The classifier runs frame-level work in slots of two core cycles and
beat-level work every cycle. A frame is written into the frame buffer as it
arrives, and its header and record go down a fixed-latency pipeline of parser
and lookup to the policer, which decides one frame a slot in arrival order.
Egress then sends or skips the frame. The units of ``bqt_cls_top`` are listed
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 16 12 34 38

   * - Unit
     - Instance
     - Modules
     - Function
   * - ``bqt_cls_buf``
     - ``u_buf``
     - ``bqt_cls_buf``
     - Ingress checks, pacing, frame buffer, cycle count, header capture
   * - ``bqt_cls_parse``
     - ``u_parse``
     - ``bqt_cls_parse``
     - Tags, EtherType, IP, MPLS, UDP and PTP fields of the first 128 bytes
   * - ``bqt_cls_lookup``
     - ``u_lookup``
     - ``bqt_cls_lookup``, ``bqt_cls_lookup_table``
     - Key, hash, flow table, service table, CoS maps, PFC priority, queue ID
   * - ``bqt_cls_police``
     - ``u_police``
     - ``bqt_cls_police``, ``bqt_cls_police_fifo``, ``bqt_cls_police_level``,
       ``bqt_cls_police_csr``
     - Record FIFO, class and service trTCMs, sweep, decisions, statistics
       events
   * - ``bqt_cls_egress``
     - ``u_egress``
     - ``bqt_cls_egress``
     - Decision FIFO, buffer reads, skips of dropped frames, ``m_axis``
   * - ``bqt_cls_regs``
     - ``u_regs``
     - ``bqt_cls_regs``, ``bqt_cls_regs_port``, ``bqt_cls_regs_svc``,
       ``bqt_regs_apb``, ``bqt_regs_cross``
     - APB slave, clock crossing, window decode, port and service counters

The fixed latencies of the frame path are given in the following table, in
core cycles from the acceptance of a frame's last beat.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Cycles
     - Cycle of its output
   * - Header and record to the parser (``HDR_LATENCY``)
     - 1
     - 1
   * - Parser (``PARSE_LATENCY``)
     - 3
     - 4
   * - Lookup (``LOOKUP_LATENCY``)
     - 9
     - 13
   * - Policer, from its input to the decision, with no frame waiting
     - 10 to 13
     - 23 to 26
   * - Egress, from the decision to the first beat on ``m_axis``
     - 3
     - 26 to 29

The policer bounds the stamps of its sweep with the sum of the first three
latencies, so each of those units holds its latency exactly, and an assertion
in each checks it.

2. Ingress and frame buffer (``bqt_cls_buf``)
=============================================

``bqt_cls_buf`` accepts one ingress beat a cycle, checks each frame, writes its
beats into the frame buffer and presents the frame's header and record to the
parser exactly one cycle after the frame's last beat is accepted. It also
keeps the core cycle count ``now``, serves the reads of the egress and frees
buffer space and frame records when the egress reports a frame done.

2.1 Accept and ready
--------------------

A beat is accepted in a cycle with ``s_axis_tvalid`` and ``s_axis_tready``
both high. ``s_axis_tready`` depends on flops and, for the pacing, on
``s_axis_tvalid`` and ``s_axis_tlast``. It is low under any of the conditions
in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Reason
   * - ``core_ready`` low
     - Core reset or post-reset sweep
   * - Buffer full and the offered beat would be written
     - No free beat. Beats past the frame limit are not written and are
       accepted even while the buffer is full.
   * - All ``CFG.records`` records taken and the offered beat is a first beat
     - A record is reserved at SOP. A frame in progress already holds its
       own record and is never held for this reason.
   * - A last beat was accepted in the previous cycle and the offered beat
       is a last beat
     - One-beat frames are paced to one per slot, so last beats are at least
       two cycles apart.

No buffer space is reserved at SOP. Every frame ahead of a partly written
frame is complete and will leave, and the buffer holds a whole maximum frame,
so a started frame always completes.

2.2 Frame checks
----------------

A beat counter (9 bits, saturating at 511) counts the beats of the current
frame before the offered one. It is zero at SOP and selects the first and
second beats for the header, the beats to discard and the frame length. The
checks made at each beat and their results in the record are given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Record field
     - Rule
   * - ``keep_error``
     - A beat before the last has a ``tkeep`` other than all ones, or the last
       beat has a zero ``tkeep`` or one not contiguous from byte 0. The flag is
       sticky over the frame.
   * - ``length``
     - 64 x (beats - 1) + popcount of the last beat's ``tkeep``, counting
       discarded beats, saturating at 16,383.
   * - ``too_long``
     - The frame has more than ``CFG.max_frame_bytes`` bytes. Beat *n*
       (from 0) is written only while *n* is below ``cfg_max_beats(CFG)``
       (144 at full size). Later beats are accepted and discarded.
   * - ``runt``
     - A one-beat frame with fewer than 14 bytes.
   * - ``mac_error``
     - ``tuser`` error bit of the last beat.
   * - ``beats``
     - Beats written, at most ``cfg_max_beats(CFG)``.
   * - ``last_bytes``
     - Popcount of the last written beat's ``tkeep``. It is 64 when the last
       beat was discarded, and can be 0 for a frame with ``keep_error``.
   * - ``port``, ``timestamp``
     - ``tuser`` fields of the first beat.
   * - ``time_stamp``
     - ``now`` in the cycle that accepts the last beat.

The popcount, the contiguity check and the length sum are taken straight from
the input pins into the record flops. This is the unit's longest path (section
2.7).

2.3 Header
----------

The header register holds 1,024 bits, the first two beats of the frame. At
SOP the first beat is loaded into bytes 0 to 63 and bytes 64 to 127 are
cleared. The second beat, if any, is loaded into bytes 64 to 127. Each byte
whose ``tkeep`` bit is low is loaded as zero, so bytes past the end of the
frame read as zero.

``hdr.valid`` is a flop set by the acceptance of a last beat, so ``hdr`` is
presented exactly one cycle after it (``HDR_LATENCY`` = 1) for one cycle. The
header, ``port`` and ``timestamp`` are read from the flops loaded at SOP
without a copy. They stay unchanged until the next SOP is accepted, which is
at the earliest in the cycle that presents ``hdr``, and a flop loaded in that
cycle changes only at its end. The other record fields are loaded at the last
beat.

``now`` is a 20-bit counter that is 0 in the first cycle after the core reset
is released and wraps.

2.4 Frame buffer
----------------

The buffer is a ring of ``CFG.buffer_beats`` words of 512 bits in a
``bqt_ram_1r1w`` (256 words at full size, 16 register-file macros of 128 x 64
in two rows). The following table lists its ports.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Port
     - Use
   * - Write
     - Accepted beat that is not discarded, at the write pointer, straight
       from ``s_axis_tdata`` (every byte, including those whose ``tkeep`` bit
       is low). The write pointer then steps by one.
   * - Read
     - ``rd_req`` of the egress, at ``rd_req.addr``. ``rd_rsp.data`` is the
       RAM output in the next cycle and ``rd_rsp.valid`` a flop copy of
       ``rd_req.valid``.

The egress hands buffer space back through ``frame_free`` in the order in
which the beats were written: one beat in the cycle after each read of a
kept frame, and every beat of a dropped frame at once. ``frame_free.last``
marks the last beats of a frame, which also free its record. A count of used
beats rises with each write and falls by ``frame_free.beats``, and the free
pointer steps by the same amount around the ring. The record count rises at
each accepted SOP and falls at each ``frame_free`` with ``last`` set.

A beat read in cycle *r* is handed back in *r* + 1, when the RAM output
already holds its data. The used count falls at the end of that cycle, so
the word can be written again in *r* + 2 at the earliest. The egress reads
only frames that have been decided, whose beats were written at least 13
cycles earlier, so a read never meets the write of the same word, and no
bypass is needed.

2.5 Occupancy and wait behind a full buffer
-------------------------------------------

The figures of this section and the next use the symbols of the following
table. *T* is the budget from the acceptance of a frame's last beat to its
``decision.valid`` (1 + 3 + 9 + 14), which holds while the policer keeps up
with arrivals.

.. list-table::
   :header-rows: 1
   :widths: 12 58 15 15

   * - Symbol
     - Meaning
     - Full
     - Small
   * - *N*
     - ``CFG.buffer_beats``
     - 256
     - 64
   * - *M*
     - ``cfg_max_beats(CFG)``, the most beats written for one frame
     - 144
     - 32
   * - *R*
     - ``CFG.records``
     - 128
     - 16
   * - *T*
     - Last beat accepted to ``decision.valid``, in cycles
     - 27
     - 27
   * - *H*
     - min(*M*, *N* - *R* + 1), the most beats the oldest frame can
       still hold when every record is taken
     - 129
     - 32

The egress handles one frame action a cycle. It reads a beat of a kept frame
in every cycle while ``m_axis_tready`` is high, and a dropped frame takes one
cycle for all its beats, so it hands back at least one beat a cycle while it
has a decision to work on. It is idle only while the oldest frame in the
buffer waits for its decision. At such a cycle the buffer holds that frame's
beats (at most *M*) and the beats accepted since its last beat (at most *T*),
and one more beat can be written before the egress hands back its first
beat. With ``m_axis_tready`` high the buffer thus never holds more than
*M* + *T* + 1 beats, which is 172 of 256 beats at full size and 60 of 64 at
the small size. Both stay below *N*, so the buffer never fills while
``m_axis_tready`` has been high for three cycles, and a stream of any frame
sizes is never held back by the buffer.

The buffer can fill only while ``m_axis_tready`` is low. The egress then has
three beats read ahead in its output register and skid entries, and it has
already skipped every dropped frame at the head. The oldest frame in a full
buffer is decided, because at least *N* - *M* beats (112, or 32 at the small
size) were accepted after its last beat, which is more than *T*. When
``m_axis_tready`` rises in cycle *o*, the egress reads in *o* + 1, hands the
beat back in *o* + 2, and ``s_axis_tready`` rises in *o* + 3. A beat that
waits behind a full buffer with ``m_axis_tready`` high is therefore held for
at most 3 cycles, at both sizes.

If the policer falls behind, after bursts of frames above the 100 Gb/s line
rate, a frame is decided *T* + *X* cycles after its last beat, and the peak
rises by *X*. The buffer can then fill with ``m_axis_tready`` high once
a frame is decided *N* - *M* - 1 cycles or more after its last beat (111, or
31 at the small size), and a beat then waits at most that decision delay less
*N* - *M* - 2 cycles (41 cycles at full size when every frame is decided 151
cycles after its last beat).

A SOP also waits while every record is taken. With ``m_axis_tready`` high,
the oldest frame then still holds at most *H* beats, read one a cycle from
*o* + 1, and its record is freed with its last beat, so a SOP waits at most
*H* + 2 cycles (131 at full size and 34 at the small size).

2.6 Worst-case delay
--------------------

The worst-case delay *D* runs from the cycle *o* in which a frame's first
beat is offered on ``s_axis`` to the cycle in which that frame's first beat
is presented on ``m_axis``, with ``m_axis_tready`` high from *o* on and the
frame's beats offered back to back. *D* is the larger of the two paths of the
following table.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Path
     - Cycles
     - Full
     - Small
   * - Beats ahead: three beats read ahead and a full buffer, sent one a
       cycle
     - *N* + 3
     - 259
     - 67
   * - Own beats: a record wait, the frame's own beats, its decision and
       the egress
     - *H* + *M* + *T* + 4
     - 304
     - 95
   * - *D*
     -
     - 304 (844.2 ns)
     - 95 (263.8 ns)

Beats ahead. Every frame ahead of the frame is complete in cycle *o*, so all
are decided by *o* + *T* - 1. The egress presents the three beats it holds in
*o*, *o* + 1 and *o* + 2, and from *o* + 1 it reads the *N* beats of the
buffer one a cycle, each presented two cycles after its read. A dropped frame
ahead takes one cycle for one beat or more. The frame's first beat is thus
read by *o* + *N* + 1 and presented by *o* + *N* + 3. The frame is decided by
then, because its own beats enter from *o* + 3, one a cycle as the egress
hands back space, and its last beat is accepted by *o* + *M* + 2, which is
*T* + 1 cycles or more before *o* + *N* at both sizes.

Own beats. When every record is taken, the frame's first beat waits for the
oldest frame, at most *H* beats, and is accepted in *o* + *H* + 2. Its last
beat follows *M* - 1 cycles later, its decision *T* cycles after that, and
its first beat is presented 3 cycles after the decision. Its beats find
space, because the egress has handed back *H* beats by then and goes on
handing back one a cycle.

At full size the own-beats path is reached by a 144-beat frame offered
behind a 132-beat frame, of which three beats were read ahead while
``m_axis_tready`` was low, and 127 one-beat frames. The beats-ahead path is
reached by a frame offered behind a 144-beat and a 115-beat frame held in the
same way. A decision that comes *X* cycles later than
*T* (section 2.5) adds at most *X* cycles to *D*.

2.7 Implementation
------------------

The unit's longest path runs from ``s_axis_tkeep`` through the popcount and
the length sum to the record flops. Its cells, macros and worst slack at full size, from ``make synth-cls``, are
listed in the README.

2.8 Assertions
--------------

The following table lists the unit's assertions.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Name
     - Property
   * - ``bqt_cls_buf_no_overflow``
     - No beat is written into a full buffer.
   * - ``bqt_cls_buf_records``
     - No SOP is accepted with every record taken, and no record is freed
       with none taken.
   * - ``bqt_cls_buf_free_known``
     - Beats are freed only for frames whose last beat was accepted.
   * - ``bqt_cls_buf_free_beats``
     - Each ``frame_free`` frees at least one beat of the oldest complete
       frame, never more than were written for it, and has ``last`` set
       exactly when it frees that frame's final beat.
   * - ``bqt_cls_buf_read_written``
     - Each read lies inside the beats of complete frames not yet freed, so a
       read never overtakes the write pointer.
   * - ``bqt_cls_buf_pacing``
     - No two last beats are accepted in consecutive cycles.

Elaboration checks require ``cfg_max_beats(CFG)`` to be at most
``CFG.buffer_beats`` and below 256, and ``CFG.buffer_beats`` to be at most
256.

3. Parser (``bqt_cls_parse``)
=============================

3.1 Pipeline
------------

The parser (``bqt_cls_parse``) takes the header of a frame (its first 128
bytes and its frame record) and gives the parsed fields exactly
PARSE_LATENCY = 3 cycles later. It holds no state besides its pipeline
registers and accepts a header in every cycle, although the buffer sends one
per slot at most. The frame record passes through unchanged. The work of each
cycle is given in the following table, with cycle *h* the cycle in which
``hdr.valid`` is high.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Cycle
     - Stage
     - Work
   * - *h*
     - A
     - Outer and inner tag from the TPIDs at bytes 12 and 16 and the length,
       tag count n (0 to 2). EtherType and the six L3 bytes used (0, 1, 2,
       6, 7 and 9 from the L3 start) through 3:1 multiplexers on n. Bytes
       present from the L3 start (length - 14 - 4n, clamped to 0 and 127).
       The UDP destination port and first PTP byte at each of the 13 UDP
       header starts (39 fixed bytes) are registered without selection.
   * - *h* + 1
     - B
     - IPv4 and IPv6 recognition, DSCP, MPLS TC, PTP over Ethernet, UDP
       conditions. UDP place k from n and IHL, then a 13:1 multiplexer on k
       for the port and the first PTP byte.
   * - *h* + 2
     - C
     - Port compare with 319 and 320, PTP flag and message type. Output
       register.

No stage shifts the header by a variable amount. Every UDP header start is
34 + 4k bytes, with k = n + IHL - 5 for IPv4 (0 to 12) and k = n + 5 for
IPv6, so the selection in stage B is one multiplexer of 13 fixed places. The
last byte read is byte 90 (the first PTP byte after an IPv4 header of IHL 15
behind two tags), so every field lies inside the 128 bytes and only the frame
length decides whether its bytes are present.

3.2 Field rules
---------------

A field is set only when every byte it reads lies below the frame length.
The presence conditions are given in the following table, with L3 the offset
of the L3 header and U that of the UDP header.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Condition
   * - ``outer_tag``
     - TPID 0x8100, 0x88A8 or 0x9100 at bytes 12 and 13, length at least 16
   * - ``inner_tag``
     - ``outer_tag``, one of the three TPIDs at bytes 16 and 17, length at
       least 20
   * - EtherType
     - Length at least L3. A TPID at bytes 12 or 16 of a tag that is not
       complete is taken as the EtherType and matches nothing, and so is a
       third TPID.
   * - ``ipv4``
     - EtherType 0x0800, bytes L3 and L3 + 1 present, version 4, IHL at
       least 5
   * - ``ipv6``
     - EtherType 0x86DD, bytes L3 and L3 + 1 present, version 6
   * - ``mpls``
     - EtherType 0x8847 or 0x8848, bytes L3 to L3 + 3 present, TC from bits
       3:1 of byte L3 + 2
   * - ``ptp`` over Ethernet
     - EtherType 0x88F7, byte L3 present, message type from its low nibble
   * - ``ptp`` over UDP
     - IPv4 with bytes up to L3 + 9 present, protocol 17, MF and fragment
       offset zero, U = L3 + 4 x IHL; or IPv6 with byte L3 + 6 present and
       next header 17, U = L3 + 40. Destination port (U + 2, U + 3) 319 or
       320 and byte U + 8 present. Message type from the low nibble of byte
       U + 8.

A field that is absent reads zero, together with its values: PCP, DEI and VID
of a missing tag, DSCP when neither IP flag is set, the TC without ``mpls``
and the message type without ``ptp``. The lookup therefore sees VID 0 for an
absent tag without a test of its own.

3.3 Assertions
--------------

The parser checks the following properties in simulation.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Property
   * - ``bqt_cls_parse_one_per_slot``
     - No header in two consecutive cycles
   * - ``bqt_cls_parse_latency``
     - Every header gives parsed fields exactly 3 cycles later
   * - ``bqt_cls_parse_no_spurious``
     - Parsed fields only 3 cycles after a header
   * - ``bqt_cls_parse_frame_kept``
     - The frame record leaves as it came

3.4 Implementation
------------------

The parser's longest path runs from ``hdr`` to the stage A registers.
Its cells, macros and worst slack at full size, from ``make synth-cls``, are
listed in the README.

4. Lookup (``bqt_cls_lookup``)
==============================

4.1 Pipeline
------------

The lookup (``bqt_cls_lookup``) takes the parsed fields of a frame and gives
its classification exactly LOOKUP_LATENCY = 9 cycles later, for every frame.
Each table is read once per frame at a fixed cycle, and every RAM output is
registered before any logic uses it. The work of each cycle is given in the
following table, with cycle *p* the cycle in which ``parsed.valid`` is high.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - *p*
     - PORT_CTRL and PORT_DSCP of the frame's port index are read from
       flops. Key by the port's key mode, CRC-10 of the key, PFC priority.
   * - *p* + 1
     - Flow table read at the set (the low bits of the CRC).
   * - *p* + 2
     - The four ways are registered.
   * - *p* + 3
     - The four keys are compared at once. The lowest valid way that
       matches gives the service, and a miss gives the port's default
       service.
   * - *p* + 4
     - Service table read.
   * - *p* + 5
     - The service record is registered.
   * - *p* + 6
     - Trust mode with its fallbacks, CoS entry address, express test on
       the PTP mask. CoS map read when a map entry is used.
   * - *p* + 7
     - The CoS entry is registered.
   * - *p* + 8
     - Class and color (reserved color 3 taken as red), queue ID, express
       queue ID and green color. Output register.

The result is valid in cycle *p* + 9. The frame record passes through
unchanged. A frame sampled in cycle *p* uses the PORT_CTRL and PORT_DSCP
values of that cycle for its whole lookup.

The key is {mode, port, outer VID, inner VID}. Key mode 3 behaves as mode 2
and puts 2 in the key's mode field. The CRC is linear, so the lookup hashes
the VID terms straight from the parsed fields and selects them by the key
mode afterwards, which keeps the PORT_CTRL multiplexer out of the XOR trees.
Each bit of the set is the XOR of the key bits listed in the following table
(key bit 29 is the top bit of the mode). At fewer sets the set is the low
bits of this value.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Set bit
     - Key bits XORed
   * - 9
     - 29 27 26 23 22 18 16 15 14 8 3 2 1 0
   * - 8
     - 28 27 25 23 21 18 17 16 13 8 7 3
   * - 7
     - 27 26 24 22 20 17 16 15 12 7 6 2
   * - 6
     - 26 25 23 21 19 16 15 14 11 6 5 1
   * - 5
     - 25 24 22 20 18 15 14 13 10 5 4 0
   * - 4
     - 27 26 24 22 21 19 18 17 16 15 13 12 9 8 4 2 1 0
   * - 3
     - 29 27 25 22 21 20 17 12 11 7 2
   * - 2
     - 28 26 24 21 20 19 16 11 10 6 1
   * - 1
     - 29 27 25 23 20 19 18 15 10 9 5 0
   * - 0
     - 28 27 24 23 19 17 16 15 9 4 3 2 1 0

4.2 Memories
------------

The tables of the full-size configuration are listed in the following table.
The three RAMs are ``bqt_ram_1r1w`` instances. A flow entry is written under
the write mask of its way, so a FLOW_KEY commit writes one whole entry in one
write without reading the row first. The lookup and the register port never
use one table in the same cycle, so each table sees one access a cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 20 12 48

   * - Table
     - Words x bits
     - Kind
     - Content
   * - Flow table
     - 1,024 x 164
     - 1R1W
     - One set a word, way w at bits 41w + 40 to 41w as {valid, key 30,
       service 10}
   * - Service table
     - 1,024 x 32
     - 1R1W
     - The SERVICE register
   * - CoS maps
     - 2,048 x 5
     - 1R1W
     - Map m entry i at word 128m + i, {color 2, class 3}
   * - PORT_CTRL
     - 16 x 17
     - Flops
     - Key mode, miss drop, DSCP-based PFC, default priority, default
       service
   * - PORT_DSCP
     - 16 x 64 x 3
     - Flops
     - PFC priority per port and DSCP
   * - Flow staging
     - 1 x 10
     - Flop
     - Service of the next FLOW_KEY commit

The wrappers place the flow table in 21 register-file macros of 128 x 64
(eight sets a macro word), the service table in 4 and the CoS maps in 2.
At a smaller configuration the service of a flow entry, of PORT_CTRL and of
the staging register, and the CoS map of a service word, are narrower
(section 4.5).

4.3 Register access
-------------------

The lookup answers window 1. A request is decoded in the cycle *r* in which
it is first seen and answered with ``done`` for one cycle. A table access
waits for a cycle in which the lookup does not use that table. Frames arrive
at most every other cycle, so the wait is one cycle at most, and a register
access never delays a frame. The cycle of ``done`` for each kind of access is
given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Access
     - ``done`` in cycle
   * - PORT_CTRL or PORT_DSCP, read or write
     - *r* + 2
   * - FLOW_SERVICE write (staging only)
     - *r* + 2
   * - Error (see below)
     - *r* + 2
   * - Table write (COS, SERVICE, FLOW_KEY)
     - *r* + 2 or *r* + 3
   * - Table read (COS, SERVICE, FLOW_SERVICE, FLOW_KEY)
     - *r* + 4 or *r* + 5

Every core access to window 1 is therefore answered within 5 cycles of its
request. The answer is an error, with read data zero and no change, for an
address whose bits 1:0 are not zero, an offset that no register occupies, an
index beyond the table at the configuration (port, CoS word, service or flow
entry) and any access before ``init_done``. A FLOW_SERVICE read returns the
service of the live entry, never the staging register. Byte strobes are
ignored.

A write takes effect in one cycle, and a lookup reads a table entry in one
cycle, so a frame sees either the whole old or the whole new entry. Which one
it sees depends only on the cycle *p* in which its parsed fields reach the
lookup, as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Register written
     - Old value for
     - New value for
   * - PORT_CTRL, PORT_DSCP
     - *p* <= *r* + 1
     - *p* >= *r* + 2
   * - FLOW_KEY (commit)
     - *p* <= *r*
     - *p* >= *r* + 1
   * - SERVICE
     - *p* <= *r* - 3
     - *p* >= *r* - 2
   * - COS
     - *p* <= *r* - 5
     - *p* >= *r* - 4

In terms of the answer, a frame whose parsed fields reach the lookup in the
cycle of the write's ``done`` or later is looked up with the new value of
every register, and one that reached it 5 cycles or more before the write's
request with the old value. The table write happens in the first cycle after
*r* in which the table is free. It moves from *r* + 1 to *r* + 2 only when a
frame reads the table in *r* + 1, and the next frame reads it in *r* + 3 at
the earliest, so the boundary does not depend on the wait.

4.4 Post-reset sweep
--------------------

After the core reset the lookup writes zero to one word of each RAM per
cycle, word i in the i-th cycle after the reset is released, for as many
cycles as the largest table has words (2,048 at full size, 512 at the small
configuration). PORT_CTRL, PORT_DSCP and the staging register are reset to
zero. ``init_done`` rises in the cycle after the last write. Every service is
then disabled, every flow entry invalid, every CoS entry class 0 green, and
every port keys by port only with default service 0 and default priority 0.

4.5 Index widths
----------------

A field that names an entry of a table is stored and used at the index width
of that table, log2 of its size, so no index can lie beyond its table at any
configuration. The upper bits of such a register field are dropped at the
write and read as zero. At full size every index width equals the width of
its register field. The fields are given in the following table, with their
widths at full size and in the reduced configuration.

.. list-table::
   :header-rows: 1
   :widths: 35 15 15 35

   * - Field
     - Full
     - Reduced
     - Use
   * - Frame port, as an index
     - 4
     - 2
     - PORT_CTRL and PORT_DSCP. The key and the record carry the whole
       port
   * - PORT_CTRL.default_service
     - 10
     - 4
     - Service of a flow table miss
   * - FLOW_SERVICE staging and the service of a flow entry
     - 10
     - 4
     - Service of a hit
   * - SERVICE.cos_map
     - 4
     - 2
     - CoS map address, 128 x map + entry

The service that leaves the lookup is therefore always below CFG.services,
which the policer and the service counters rely on. The SERVICE field
express_port is kept whole, because it names a queue of Bequia-TM and no
table of the classifier.

Elaboration checks that the number of ports, services and CoS maps is each a
power of two, at least 2 and within its register field, and that the number
of flow sets is a power of two no larger than 1,024.

4.6 Assertions
--------------

The lookup checks the following properties in simulation.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Assertion
     - Property
   * - ``bqt_cls_lookup_one_per_slot``
     - No parsed fields in two consecutive cycles
   * - ``bqt_cls_lookup_after_sweep``
     - No frame before ``init_done``
   * - ``bqt_cls_lookup_latency``
     - Every frame gives a result exactly 9 cycles later
   * - ``bqt_cls_lookup_no_spurious``
     - A result only 9 cycles after a frame
   * - ``bqt_cls_lookup_frame_kept``
     - The frame record leaves as it came
   * - ``bqt_cls_lookup_port_range``, ``_service_range``, ``_cos_range``
     - The port index, the service read address and the CoS read address
       lie within their tables
   * - ``bqt_cls_lookup_result_service``
     - The service of every result lies below CFG.services
   * - ``bqt_cls_lookup_csr_done_pulse``
     - ``done`` lasts one cycle
   * - ``bqt_cls_lookup_csr_done_with_request``
     - ``done`` only while a request is held
   * - ``bqt_cls_lookup_csr_held``
     - A request stays unchanged until its ``done``
   * - ``bqt_cls_lookup_csr_bound``
     - An access is answered within 5 cycles
   * - ``bqt_cls_lookup_table_one_access``
     - No table is read and written in one cycle
   * - ``bqt_cls_lookup_table_access_free``
     - No register access or sweep write in a lookup read cycle of the
       same table

4.7 Implementation
------------------

The lookup's longest path runs from ``parsed`` through the key hash to the
first stage register, because the VID terms of the hash are computed ahead of
the port's key mode. Its cells, macros and worst slack at full size, from ``make synth-cls``, are
listed in the README.

5. Policer (``bqt_cls_police``)
===============================

5.1 Design
----------

The policer (``bqt_cls_police``) decides every classified frame in arrival
order, one frame per slot of two core cycles. It holds the records of waiting
frames in a record FIFO, runs each policed frame through the class policer and
the service policer of its queue, and sends the decision to egress with the
two statistics events. Both policer levels are identical copies of one
pipeline (``bqt_cls_police_level``), each with its own state RAM and its own
copy of the 256 profiles, so that each level reads one state and one profile
per slot. The two levels meet in one cycle only, where the final color is
formed from the initial color and both level colors and returned to both
levels to choose their charges.

The unit consists of four modules, listed in the table below.

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``bqt_cls_police``
     - Slot sequencing, sweep walk and bound, issue, final color, decision and
       statistics registers
   * - ``bqt_cls_police_fifo``
     - Record FIFO: policing fields and egress fields in two RAMs, head
       register
   * - ``bqt_cls_police_level``
     - One level: state RAM, profile RAM, operations in flight, elapsed time,
       products, update loop, write-back, post-reset sweep of its RAMs
   * - ``bqt_cls_police_csr``
     - Register window 2: profile staging and commit, policer reads and
       writes, level capture

5.2 Slots and issue
-------------------

Slots start in the first cycle in which ``init_done`` is high and follow one
another every two cycles. The first cycle of a slot is the issue cycle. A
four-bit slot counter, zero in the first slot, reserves slot 15 of every 16
for the sweep. In every other slot the frame in the head register, if any, is
issued. Frames dropped by the record (ERROR, LONG, KEEP, RUNT) or by the
lookup (MISS, SERVICE) and express frames take a slot and a decision but
start no operation in either level. A policed frame starts one operation in
each level, on class policer ``service x 8 + class`` and on service policer
``service``. A sweep starts one operation in each level, on class policer
``i`` and service policer ``j``, which begin at 0 after reset and step by one
(wrapping) at every sweep.

Every frame takes exactly nine cycles from its issue to ``decision.valid``.
The RAMs are shared by phase: operations read and write the state RAMs and
read the profile RAMs only in the first cycle of a slot, and register
accesses use only the second cycle.

5.3 Pipeline
------------

The table below gives the work of each cycle of an operation, counted from
its issue in cycle 0. Every RAM output is registered before it is used.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - Source found among the operations in flight on the same policer.
       State RAM read at the policer index, unless an operation in flight
       holds a newer state.
   * - 1
     - State RAM data registered.
   * - 2
     - Profile index and stamp taken from the RAM data or from the source.
       Profile RAM read. Elapsed time ``e = (t - stamp) mod 2^20``, zero if
       ``e >= 2^19``.
   * - 3
     - Profile RAM data registered.
   * - 4
     - Four partial products of 8 x 19 bits per rate (CIR and PIR), one per
       rate byte. Counted length ``B = clamp(length + adjust, 0, 16383)``,
       zero for a sweep.
   * - 5
     - Products ``rate x e`` summed (51 bits). ``burst < B`` and
       ``burst - B`` formed for CBS and PBS.
   * - 6
     - Fill capped at ``2^47 - 1``. Loop constants ``fill``,
       ``fill - burst x 2^26`` and ``fill - B x 2^26`` per bucket. Tokens of
       sources two to five slots back selected.
   * - 7
     - Loop, first cycle: tokens (taken from the previous slot's result when
       the source is one slot back) added to the three constants, low 24
       bits and both choices of the high 25 bits.
   * - 8
     - Loop, second cycle: high halves chosen by the low carries. Level
       color, final color, charge by the final color, result registered.
       Decision and statistics registered.
   * - 10
     - State written back: result tokens, the operation's time as stamp, the
       profile index.

5.4 Update loop
---------------

A frame can meet the same policer in the next slot, so the loop from one
operation's result to the next operation's result closes in the two cycles
7 and 8. Everything that does not depend on the tokens is computed before
the loop: the products, the fill cap and three constants per bucket. In
cycle 7 the loop only adds the tokens to each constant, which gives the
three sums of the table below for each bucket.

.. list-table::
   :header-rows: 1

   * - Sum
     - Meaning
   * - ``tokens + fill``
     - Filled level ``S`` when it stays below the burst
   * - ``tokens + fill - burst x 2^26``
     - Not negative when the bucket saturates at ``burst x 2^26``
   * - ``tokens + fill - B x 2^26``
     - Negative when ``S < B x 2^26``, otherwise the charged level
       ``S - B x 2^26``

Each 49-bit sum is split at bit 24 across the two cycles (carry select), so
that neither cycle carries through all bits. In cycle 8 the bucket is short
of the counted length if it saturates and ``burst < B``, or if it does not
and the third sum is negative. The level is red when the peak bucket is
short, yellow when the committed bucket is short, green otherwise, and green
always at profile 0. The new level of each bucket is then one of four values
ready at the start of cycle 8: ``burst x 2^26``, ``(burst - B) x 2^26``,
``S`` or ``S - B x 2^26``, chosen by the saturation and by whether the final
color charges the bucket. A level with profile 0 gets zero constants and a
saturation test that never passes, so its tokens leave the loop unchanged.
A sweep has ``B = 0`` and charges nothing.

5.5 Operations in flight and bypass
-----------------------------------

An operation writes its state back ten cycles after its issue, so the RAM
holds a stale state of a policer while any of the five previous slots
operates on it. Each level keeps the index, time, profile index and a kill
bit of the operations of the last six slots. At issue the newest live
operation on the same policer within five slots becomes the source, and the
RAM read is skipped. The source's time is the stamp, so the elapsed time of
a bypassed operation is the difference of the two policing times, and the
products stay outside the loop. Tokens come from the loop's result register
for a source one slot back, and in cycle 6 from the result register and a
three-deep history of results for sources two to five slots back.

A register write of a policer in cycle ``W`` sets the kill bit of every
operation in flight on that policer. Killed operations still complete their
decisions on the state they read, but write nothing back and are never a
source. Operations issued after ``W`` read the written state from the RAM.

5.6 Sweep and bound
-------------------

The sweep bound of a slot is the policing time of the head register's frame,
or ``now - 13`` (HDR_LATENCY + PARSE_LATENCY + LOOKUP_LATENCY) when no frame
waits. At a slot start the head register always holds the oldest waiting
frame, and a frame arriving in that cycle carries exactly ``now - 13``, so the
bound never exceeds the policing time of a frame not yet issued. A sweep
fills both buckets of its two policers to the bound and stamps them with it,
leaving tokens unchanged at profile 0. With 8,192 class policers and one
sweep every 32 cycles each class policer is stamped at least every 262,144
cycles, and each service policer every 32,768 cycles, within the 2^19 cycles
that the 20-bit stamp covers.

Because tokens keep every fraction bit, a sweep does not change any color
while the policer's profile is unchanged. After a profile commit the
interval since the last stamp, which may be a sweep's, is filled at the new
rate, so the model must follow the sweep schedule above to predict colors
across a profile change.

5.7 Memories
------------

The memories of the unit at full size are listed below.

.. list-table::
   :header-rows: 1

   * - Memory
     - Entries x bits
     - Wrapper
     - Accesses
   * - Class policer state
     - 8,192 x 122
     - ``bqt_ram_1r1w``, 124 macros
     - Read and write-back in the first cycle of a slot, register read or
       write in the second
   * - Service policer state
     - 1,024 x 122
     - ``bqt_ram_1r1w``, 16 macros
     - Same
   * - Profiles, class copy
     - 256 x 114
     - ``bqt_ram_1r1w``, 4 macros
     - Read in the first cycle of a slot, register read and commit in the
       second
   * - Profiles, service copy
     - 256 x 114
     - ``bqt_ram_1r1w``, 4 macros
     - Read in the first cycle of a slot, commit in the second
   * - Record FIFO, policing fields
     - 128 x 55
     - ``bqt_ram_1r1w``, 1 macro
     - Push, head refill at issue
   * - Record FIFO, egress fields
     - 128 x 116
     - ``bqt_ram_1r1w``, 2 macros
     - Push, read one cycle before the decision

A state entry holds the profile index, the stamp (20 bits) and the peak and
committed tokens (47 bits each). A profile entry holds adjust, PBS, CBS, PIR
and CIR. A frame that finds the FIFO empty goes straight to the head
register. A FIFO entry is freed when its egress fields are read, one cycle
before its decision, so the FIFO holds at most CFG.records frames.

5.8 Register access
-------------------

Register accesses of window 2 are served in the second cycle of slots, which
frames and sweeps never use. The table below gives the steps of each access.

.. list-table::
   :header-rows: 1

   * - Access
     - Steps
   * - PROF_CIR, PROF_PIR, PROF_CBS write
     - Staging register written, done next cycle
   * - PROF_PBS write
     - All five fields written to both profile copies in one cycle
   * - PROF read
     - Class profile copy read, field returned two cycles later
   * - SPOLICER, CPOLICER read
     - State read, profile index returned two cycles later, levels captured
   * - SPOLICER, CPOLICER write
     - Profile read, then two cycles later the state write: the profile,
       ``CBS x 2^26``, ``PBS x 2^26`` and the bound of the current slot
   * - LEVEL_C, LEVEL_P read
     - Captured level returned next cycle

A request accepted by the unit is answered (``done``) at most five cycles
after it is first presented, whatever the traffic. An assertion checks the
bound.

Two read-only registers are added to window 2 for the levels, which do not
fit in the policer word. A read of SPOLICER or CPOLICER captures that
policer's levels in whole bytes (token bits 46:26) as they stand in the RAM.
The table below gives the two registers.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - 0x6000
     - LEVEL_C
     - RO
     - Bits 20:0: committed level of the policer last read
   * - 0x6004
     - LEVEL_P
     - RO
     - Bits 20:0: peak level of the policer last read

The captured levels do not yet include frames issued in the last ten cycles
before the read. A policer write keeps the low log2(CFG.profiles) bits of
its profile field, and a read returns them. A policer write fills to the
bursts of the profile it names, profile 0 included, although the contents of
profile 0 never affect a color. Every access before ``init_done`` answers
with an error.

The order of a register write and frames on the same entry is set by cycles:

* A policer write whose state write falls in cycle ``W`` is seen by every
  operation issued after ``W``. Operations issued before ``W`` use the state
  before the write and write nothing back.
* A profile commit in cycle ``W`` is seen by every operation issued in cycle
  ``W - 1`` or later, which read the profile two cycles after their issue.

5.9 Post-reset sweep
--------------------

After reset each level writes zero to every state entry and every profile
entry, one entry a cycle (8,192 cycles for the class level, 1,024 for the
service level). ``init_done`` rises when both levels have finished. Until
software writes it, every policer has profile 0, passes every frame green
and keeps zero tokens.

5.10 Latency
------------

A frame presented on ``classified`` in cycle ``A`` enters the head register
in cycle ``A + 1`` when the FIFO is empty. It waits at most one cycle for a
slot start and two more if that slot is the sweep's, and its decision is
valid nine cycles after its issue. The latency from ``classified.valid`` to
``decision.valid`` with an empty FIFO is therefore 10 cycles at best and 13
cycles at worst, against the budget of 14.

5.11 Assertions
---------------

The unit checks the following properties in simulation.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Property
   * - ``bqt_cls_police_fifo_overflow``
     - No push into a full record FIFO
   * - ``bqt_cls_police_fifo_order``
     - Decisions leave in arrival order (FIFO tag sequence)
   * - ``bqt_cls_police_one_decision``
     - At most one decision per slot
   * - ``bqt_cls_police_sweep_share``
     - At most one sweep in 16 slots
   * - ``bqt_cls_police_bound_forward``
     - The sweep bound never moves back
   * - ``bqt_cls_police_bound_head``
     - At a slot start the head register holds a frame whenever one waits
   * - ``bqt_cls_police_level_elapsed``
     - No elapsed time in the negative half (``e >= 2^19``)
   * - ``bqt_cls_police_level_tokens``
     - No bucket charged below the counted length (tokens never negative)
   * - ``bqt_cls_police_level_bypass_free``
     - No state read of an entry being written back
   * - ``bqt_cls_police_service_range``
     - Every classified frame names a service below CFG.services, which the
       policer indices take as their low bits
   * - ``bqt_cls_police_level_index``, ``_profile``
     - Every policer and profile index within its table
   * - ``bqt_cls_police_csr_bound``
     - Every register access answered within five cycles

5.12 Synthesis
--------------

Everything that does not depend on the tokens is computed ahead of the update
loop, so the loop's first cycle holds the split sums and its second cycle the
selection, colors and charges. Its cells, macros and worst slack at full size, from ``make synth-cls``, are
listed in the README.

6. Egress (``bqt_cls_egress``)
==============================

``bqt_cls_egress`` takes the decisions of the policer in arrival order. A kept
frame's beats are read from the frame buffer in order and sent on ``m_axis``
with the decision's ``tuser``. A dropped frame's beats are freed without a
read. The egress keeps its own read pointer into the buffer ring. It steps by
one for each beat read and by the frame's beats for a dropped frame, so the
start of every frame is the running sum of the beats before it.

6.1 Decision queue
------------------

The queue holds up to ``CFG.records`` decisions and never fills, because no
more frames than records are in flight. Each entry holds ``keep``, ``beats``,
``last_bytes`` and ``tuser`` (119 bits). The two oldest entries are kept in
flops (the front) and the rest in a ``bqt_ram_1r1w`` of ``CFG.records``
entries (two register-file macros of 128 x 64 at full size, flops at the
small size). The head of the front is the frame being read or dropped.

A decision goes straight into the front when the RAM holds no entry and no
RAM read is in flight, and the front has room after this cycle's pop.
Otherwise it is written into the RAM. A RAM read is issued when the RAM holds
an entry and the front will have room for it in the next cycle, counting the
read already in flight. Its data is loaded into the front from the RAM
output, through two 2:1 multiplexers.

6.2 Head frame
--------------

The head issues one action per cycle, as the following table gives.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Head
     - Action
   * - Dropped
     - Read pointer steps by ``beats``. The entry is popped.
   * - Kept
     - While a credit is free, ``rd_req`` reads the beat at the read pointer,
       which then steps by one. A beat counter marks the last beat, whose read
       pops the entry.

``frame_free`` is a flop loaded at each read with one beat and at each drop
with the frame's ``beats``, with ``last`` set at the pop. It is presented in
the cycle after the read or drop, when the RAM output already holds the read
data, so a freed beat cannot be rewritten before its read has taken it. A
kept frame thus hands its space back one beat a cycle as it is read, and its
record with its last beat. A dropped frame hands back all its beats and its
record at once.

6.3 Output
----------

Three credits cover the output register and two skid entries. A read is
issued only while fewer than three beats are held or in flight, counted from
flops, so ``m_axis_tready`` has no path to ``rd_req``. One read a cycle goes
on while ``m_axis_tready`` is high. A beat arrives one cycle after its read
with its ``last``, ``last_bytes`` and ``tuser``, registered at the read. It
is loaded into the output register when that register is empty or accepted
and no skid entry is waiting, and into the next skid entry otherwise. Every
``m_axis`` signal is a flop output, and ``m_axis_tvalid`` is low during the
core reset. ``m_axis_tkeep`` is all ones except on the last beat, where it has
``last_bytes`` ones from byte 0.

6.4 Timing
----------

The latencies of the unit are given in the following table, counted with
``m_axis_tready`` high and no frame ahead.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Cycle
     - Offset
     - Event
   * - ``decision.valid``
     - *t*
     - Decision loaded into the front at the end of the cycle
   * - ``rd_req.valid``
     - *t* + 1
     - Read of the first beat
   * - ``rd_rsp``
     - *t* + 2
     - Beat loaded into the output register
   * - ``m_axis_tvalid`` (SOP)
     - *t* + 3
     - First beat presented

The first beat is not read before the decision arrives, because the SOP
already follows the decision within the budget of 4 cycles and a read ahead
would need the write pointer of the buffer. From the acceptance of a last
beat the SOP thus comes at most 1 + 3 + 9 + 14 + 3 = 30 cycles later.

The unit's longest path runs from ``m_axis_tready`` to the enables of the
output register. Its cells, macros and worst slack at full size, from ``make
synth-cls``, are listed in the README.

6.5 Assertions
--------------

The following table lists the unit's assertions.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Name
     - Property
   * - ``bqt_cls_egress_queue_overflow``
     - No decision is written into a full RAM.
   * - ``bqt_cls_egress_front_overflow``
     - The front never holds more than two entries.
   * - ``bqt_cls_egress_beats``
     - Each decision has 1 to ``CFG.buffer_beats`` beats, and a kept one has
       1 to 64 last bytes.
   * - ``bqt_cls_egress_response``
     - ``rd_rsp.valid`` comes exactly one cycle after each read.
   * - ``bqt_cls_egress_skid_overflow``
     - At most three beats are held or in flight, and at most two in the skid
       entries.
   * - ``bqt_cls_egress_axis_stable``
     - While ``m_axis_tvalid`` is high and ``m_axis_tready`` low, every
       ``m_axis`` signal holds.
   * - ``bqt_cls_egress_axis_keep``
     - ``m_axis_tkeep`` is all ones before the last beat and contiguous from
       byte 0 and not zero on it.
   * - ``bqt_cls_egress_tuser_held``
     - ``m_axis_tuser`` is the same on every beat of a frame.

The frame buffer checks that the beats freed for each frame add up to the
beats written for it, with ``last`` on the final free, and that no read
overtakes the write pointer.

7. Registers and statistics (``bqt_cls_regs``)
==============================================

bqt_cls_regs holds the APB4 slave, the clock crossing into the core domain,
the window decode, and the frame and byte counters. The APB slave and the core
half of the crossing are the traffic manager's own modules, so the handshake,
its reset behaviour and the pclk limit (below two thirds of the clk frequency)
are the same in both blocks. The unit is built from the modules in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Module
     - Domain
     - Content
   * - ``bqt_regs_apb``
     - pclk
     - APB4 slave, ID, STATUS and SCRATCH, request launch and response
       capture, ready synchronizer
   * - ``bqt_regs_cross``
     - clk
     - Request synchronizer, access sequencer, unit fan-out and response
       selection, shared with the traffic manager's bridge
   * - ``bqt_cls_regs_port``
     - clk
     - Per-port frame counters in flops
   * - ``bqt_cls_regs_svc``
     - clk
     - Per-service counters in a ``bqt_ram_1r1w``, post-reset sweep

7.1 Window decode
-----------------

The crossing holds one access at a time and presents it to the unit that
bits 19:16 of its address select, as listed in the following table. An
unmapped window is answered with an error by the crossing itself, and each
unit answers an unmapped offset of its own window with an error. ID, STATUS
and SCRATCH never reach the core. STATUS.ready is the crossing's ready level
synchronized into pclk, which follows ``core_ready``.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Window
     - Unit
     - Answer
   * - 0
     - ``bqt_cls_regs_port``
     - Second cycle of the request
   * - 1
     - ``bqt_cls_lookup``
     - Its own bound
   * - 2
     - ``bqt_cls_police``
     - Its own bound
   * - 3
     - ``bqt_cls_regs_svc``
     - Second cycle (high word, error) or at most the sixth cycle (RAM word)
   * - 4 to 15
     - None
     - Error from the crossing

The shared APB slave answers ID with the traffic manager's value. bqt_cls_regs
therefore replaces ``prdata`` with 0x4251_4301 whenever ``pready`` is high and
``paddr`` is zero, which leaves every other answer of the slave untouched. A
read that ends in an error returns zero also where a unit leaves data on its
response, because the unit responses of windows 1 and 2 are masked by their
error bit before the crossing samples them.

The crossing's simulation check allows a unit 64 core cycles to answer
(``bqt_bridge_bound``). The lookup and policer windows must answer within that
bound.

7.2 Access times
----------------

A core access is launched in the first cycle of the APB access phase when the
crossing is idle. The request passes a two-flop synchronizer into clk, is
accepted and decoded in two more cycles, and is then held to the unit until
its done. The response state passes a two-flop synchronizer back into pclk,
and ``pready`` rises one pclk cycle after it is seen. The unit part of this
time is given in the following table, counted from the first cycle in which
the unit sees its request (cycle *q*).

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Access
     - Done in cycle
     - Reason
   * - Port counter read or clear
     - *q* + 1
     - Flop read, registered response
   * - Service counter high word, any error
     - *q* + 1
     - No RAM access
   * - Service counter frames or low word, read or clear
     - *q* + 4 or *q* + 5
     - Waits at most one cycle for the RAM read port, then three pipeline
       stages

In the designer's unit testbench (pclk 97 MHz, clk 360 MHz, events on both
statistics inputs in most slots) no access to windows 0 or 3 took
more than 7 pclk cycles from the start of the access phase to ``pready``.

7.3 Port counters
-----------------

Each port has nine 32-bit wrapping counters: RX_FRAMES (k = 0), KEPT (k = 1)
and DROP[r] (k = 1 + r). They are kept as two flop arrays, RX_FRAMES of
CFG.ports x 32 bits and the outcome counters of CFG.ports x 8 x 32 bits
(4,096 bits at full size), each with an asynchronous reset. Every
``port_stat`` event adds one to RX_FRAMES and one to the outcome counter of
its reason. An event is counted at the low log2(CFG.ports) bits of its port,
so a frame of port 9 in the reduced configuration counts at port 1.

The update is a two-cycle read-modify-write, as listed in the following
table. ``port_stat`` comes at most once a slot, so a read never misses the
previous write.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Action
   * - *t*
     - ``port_stat`` valid
   * - *t* + 1
     - Event registered, both counters read into the update registers
   * - *t* + 2
     - Both counters written with their value plus one
   * - *t* + 3
     - New values visible to a register read

A write to a counter clears it, whatever the data. The clear is registered
from the decode and lands in cycle *q* + 1, the cycle of done. A clear that
lands in the read cycle of an event of the same counter gives the event a
read value of zero, and a clear that lands in its write cycle wins over the
increment. The outcome is exact: an event presented in cycle *q* - 1 or
earlier is cleared, and an event presented in cycle *q* or later is counted.
A read in cycle *q* returns the count of the events presented up to cycle
*q* - 3.

7.4 Service counters
--------------------

Each service has three 32-bit frame counters and three 48-bit byte counters,
one of each per final color. The six counters of a service form one RAM word
of 240 bits, as given in the following table, so an event reads and writes
one word. The RAM is a ``bqt_ram_1r1w`` of CFG.services words: 1,024 words at
full size, which the wrapper maps to 30 ``fakeregfile_128x64`` macros (four
words to a macro row), and 16 words of flops at the small configuration.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Content
   * - 79:0
     - Green
     - Bytes 79:32, frames 31:0
   * - 159:80
     - Yellow
     - Bytes 159:112, frames 111:80
   * - 239:160
     - Red
     - Bytes 239:192, frames 191:160

Every ``svc_stat`` event adds one frame and the event's length to the
counters of its color. Color 3 counts as red. An event is counted at the low
log2(CFG.services) bits of its service, which the lookup already keeps
below CFG.services. Register reads and clears travel through
the same pipeline as the events, as operations in their own right, so every
operation sees the result of all operations that read the RAM before it. The
pipeline is given in the following table for an operation that reads the RAM
in cycle *r*.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Cycle
     - Stage
     - Action
   * - *r* - 1
     - Event
     - ``svc_stat`` registered (events only)
   * - *r*
     - Read
     - RAM read of the service's word
   * - *r* + 1
     - Fetch
     - RAM data, replaced by a forwarded word where one is in flight,
       registered
   * - *r* + 2
     - Apply
     - Color selected. Count: frames + 1 and bytes + length (one 32-bit
       and one 48-bit adder side by side). Clear: the field set to zero.
       Read: unchanged. Result registered
   * - *r* + 3
     - Write
     - RAM write of the result (counts and clears)

The read port goes to an event whenever one is registered. A register
operation takes the first cycle without one, which is never more than one
cycle away because events come at most once a slot. Operations can therefore
read the RAM in consecutive cycles, and the word read in cycle *r* misses the
results of up to three operations ahead of it: the one in the apply stage,
the one in the write stage, and the one whose write in cycle *r* met the read
(the RAM gives undefined data for a read of the word being written). In the
fetch stage the youngest of these on the same service replaces the RAM data,
so back-to-back events of one service never lose an update. A read operation
passes its word on unchanged, so it serves as a forwarding source like a
write. The forwarded words are the apply stage's result, the write register
and a copy of the last written word (240 bits each).

A write to GREEN_FRAMES, YELLOW_FRAMES, RED_FRAMES or to the low word of a
byte counter clears that counter. A write to a high word, or to an offset of
the block that holds no counter, is refused with an error. The register
operation of an access whose request starts in cycle *q* reads the RAM in cycle
*q* + 1, or in *q* + 2 when an event takes cycle *q* + 1. In both cases an
event presented on ``svc_stat`` in cycle *q* or earlier is ordered before the
operation, and an event presented in cycle *q* + 1 or later after it. A clear
therefore loses exactly the increments presented up to cycle *q*, and a read
returns exactly the events presented up to cycle *q*. Seen from the APB, an
event presented before the access phase begins is always cleared and one
presented after ``pready`` is always counted. For one presented during the
access either outcome can occur, and that window lasts as long as the access
(section 7.2).

A read of a byte counter's low word also copies its bits 47:32 into a hold
register, which a read of any high word returns without a RAM access. The
hold register is shared by every byte counter of the unit, so software reads
a low word and then its high word with no other low-word read in between. The
hold register resets to zero with the core.

7.5 Resets
----------

After the core reset the sweep writes zero to every word of the service
counter RAM, one word a cycle (1,024 cycles at full size, 16 at the small
configuration), and then raises ``init_done``. The port counters reset at
once. Until the top level raises ``core_ready`` every core access is answered
with an error by the crossing, and no statistics event may arrive
(``bqt_cls_svc_quiet_in_sweep``).

A reset of the APB domain alone leaves every counter, the hold register and
any operation in the core pipeline untouched, because all of them are in the
core domain. The crossing survives a reset of either domain alone without a
spurious or lost access, as in the traffic manager: a request cut off by the
APB reset is still answered in the core, and the APB side waits for the core
side to show idle before it launches the next one. A core reset alone clears
the counters, and every core access gets an error until the sweep has ended
and the ready level has been seen low and high again on the APB side.

7.6 Assertions
--------------

The unit carries the assertions listed in the following table, besides those
of ``bqt_regs_apb``, ``bqt_regs_cross`` and the RAM wrapper.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Assertion
     - Checks
   * - ``bqt_cls_port_one_per_slot``, ``bqt_cls_svc_one_per_slot``
     - At most one statistics event a slot on each input
   * - ``bqt_cls_port_update_spacing``
     - No port counter read while its update is pending
   * - ``bqt_cls_port_event_mapped``, ``bqt_cls_port_clear_mapped``
     - An event or a clear names a configured port
   * - ``bqt_cls_svc_event_mapped``
     - An event names a configured service
   * - ``bqt_cls_svc_quiet_in_sweep``, ``bqt_cls_svc_no_request_in_sweep``,
       ``bqt_cls_svc_sweep_alone``
     - No event, request or counter operation during the sweep
   * - ``bqt_cls_svc_init_stays``
     - ``init_done`` stays high until a reset
   * - ``bqt_cls_svc_one_register_op``
     - One register operation at a time, with its access waiting
   * - ``bqt_cls_svc_collision_forwarded``
     - A read that meets a write of its own word is given the forwarded word
   * - ``bqt_cls_svc_color_known``
     - No operation on the reserved color
   * - ``bqt_cls_svc_access_bound``
     - A service counter access is done within six cycles
   * - ``bqt_cls_port_done_with_request``, ``bqt_cls_svc_done_with_request``
     - Done only while a request is held
   * - ``bqt_cls_regs_id_local``
     - A write to ID is never accepted
   * - ``bqt_csr_held``, ``bqt_csr_done_with_request``,
       ``bqt_csr_done_not_first``, ``bqt_csr_released``,
       ``bqt_bridge_one_request``, ``bqt_bridge_bound`` (in the crossing)
     - Request and done handshake of each of the four windows, one
       request at a time, answer within 64 cycles

7.7 Synthesis
-------------

The unit's longest path runs from the apply stage's color through the 48-bit
byte adder and the forwarding multiplexer into the fetch register. Both
crossing directions are timed. Its cells, macros and worst slack at full size, from ``make synth-cls``, are
listed in the README.
