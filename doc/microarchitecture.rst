=====================================
Bequia-TM Microarchitecture
=====================================

1. Units and timing
===================

The core runs packet-level work in slots of two cycles and cell-level work
every cycle. The eight units of ``bqt_top`` are listed in the following table
with the modules they contain.

.. list-table::
   :header-rows: 1
   :widths: 14 12 34 40

   * - Unit
     - Instance
     - Modules
     - Function
   * - ``bqt_adm``
     - ``u_adm``
     - ``bqt_adm_ingress``, ``bqt_adm_decide`` (with ``bqt_adm_tables`` and
       ``bqt_adm_wred``), ``bqt_adm_pools``, ``bqt_adm_csr``
     - Ingress skid buffer, length cut, cell writes and links, admission
       decision, pool and pair counts, XOFF, enqueue
   * - ``bqt_calloc``
     - ``u_calloc``
     - ``bqt_calloc``
     - Per-bank free lists and the choice of the write bank
   * - ``bqt_cbuf``
     - ``u_cbuf``
     - ``bqt_cbuf``
     - Cell buffer banks with registered write and read crossbars
   * - ``bqt_qm``
     - ``u_qm``
     - ``bqt_qm``, ``bqt_qm_head``, ``bqt_qm_links``
     - Queue state, packet lists, next-cell links and per-service head
       lengths
   * - ``bqt_sched``
     - ``u_sched``
     - ``bqt_sched_tables``, ``bqt_sched_elig``, ``bqt_sched_port``,
       ``bqt_sched_site``, ``bqt_sched_service``, ``bqt_sched_queue``,
       ``bqt_sched_commit``, ``bqt_sched_pick``, ``bqt_sched_owed``
     - Four-level decision pipeline (section 3)
   * - ``bqt_shp``
     - ``u_shp``
     - ``bqt_shp_port``, ``bqt_shp_bank``
     - Port and express cap buckets in flops, site and service buckets in
       RAM banks
   * - ``bqt_deq``
     - ``u_deq``
     - ``bqt_deq_queues``, ``bqt_deq_read``, ``bqt_deq_egress``,
       ``bqt_deq_csr``
     - Descriptor and express FIFOs, read grant and frame start, egress
       FIFO and output register, credits and port enables
   * - ``bqt_regs``
     - ``u_regs``
     - ``bqt_regs_apb``, ``bqt_regs_cross``, ``bqt_regs_bridge``,
       ``bqt_regs_stats``, ``bqt_regs_qcount``
     - APB slave, clock-domain bridge, window decode, statistics

The units exchange the structs of ``bqt_pkg``. Every struct that carries a
``valid`` field is a one-cycle event unless a ready signal is named below. The
cycle numbers in this document count from the cycle in which the producing
flop presents the event (cycle *t*).

1.1 Cell path
-------------

The following table gives the timing of the cell path.

.. list-table::
   :header-rows: 1

   * - Interface
     - Producer to consumer
     - Rule
   * - ``alloc_rsp``
     - calloc to adm
     - An offer, driven from calloc flops and ``read_bank`` only. It never
       depends on ``alloc_req``. The cell is taken in cycle *t* when
       ``alloc_req`` and ``alloc_rsp.valid`` are both high.
   * - ``read_bank``
     - deq to calloc
     - Driven from a deq flop. It names the bank of the ``rd_req`` that deq
       presents in cycle *t* + 1.
   * - ``cell_wr``
     - adm to cbuf
     - Presented in cycle *t* + 1 for a cell taken in cycle *t*, so it never
       meets the read of the same bank.
   * - ``rd_req``, ``rd_rsp``
     - deq and cbuf
     - ``rd_rsp`` carries the data in cycle *t* + 3.
   * - ``link_wr``
     - adm to qm
     - Writes ``next`` at index ``cell_id``. At most one a cycle.
   * - ``link_rd_req``, ``link_rd_rsp``
     - deq and qm
     - ``link_rd_rsp`` carries the link in cycle *t* + 2.
   * - ``free_out``
     - deq to calloc
     - At most one a cycle, after both the data and the link of the cell were
       read.

1.2 Packet path
---------------

The following table gives the timing of the packet path.

.. list-table::
   :header-rows: 1

   * - Interface
     - Producer to consumer
     - Rule
   * - ``enq_req``, ``enq_ready``
     - adm to qm
     - Valid and ready. adm presents at most one a slot. qm keeps
       ``enq_ready`` high whenever the previous request was at least two
       cycles earlier. An enqueue and a pop presented in one cycle act pop
       first.
   * - ``enq_note``
     - qm to sched
     - One pulse per accepted enqueue, in the cycle from which the queue's
       ``nonempty`` bit and head information show the frame.
   * - ``nonempty``
     - qm to sched
     - A flop vector. An enqueue accepted in cycle *t* is shown from
       *t* + 2 on, or from *t* + 3 on when a pop was presented in cycle *t*.
       A pop presented in cycle *t* that empties its queue is shown from
       *t* + 2 on.
   * - ``head_req``, ``head_rsp``
     - sched and qm
     - ``head_rsp`` answers in cycle *t* + 1 with the head length and the
       more-than-one bit of the eight queues of the service. It reflects every
       pop presented in cycle *t* - 4 or earlier and every enqueue already
       shown in ``nonempty``. An empty queue reads length 0 and more-than-one
       0.
   * - ``pop_req``
     - sched to qm
     - At most one a slot, and never in two consecutive cycles, only for a
       queue that holds a frame after every earlier pop. qm presents its
       ``desc`` exactly four cycles later, so descriptors follow pop order.
   * - ``desc``
     - qm to deq
     - Always accepted. sched counts per port and priority the descriptors and
       cells it has issued and ``desc_pop`` returns. Port readiness keeps each
       count below the FIFO depth, and an assertion checks it at every commit.
   * - ``desc_pop``
     - deq to sched
     - One pulse, with the frame length, in the cycle after a descriptor
       leaves its port and priority FIFO at the start of its frame.
   * - ``xdesc``, ``xfree``
     - adm and deq
     - ``xdesc`` at EOP of an admitted express frame, always accepted because
       adm reserved the entry at the decision. ``xfree`` pulses when an
       express descriptor leaves its FIFO.
   * - ``release_out``
     - deq to adm
     - At most one a slot. deq never reads the last cell of two frames in
       consecutive cycles.
   * - ``port_enable``
     - deq to adm and sched
     - Flops of PORT_CTRL. adm tests the enable of an express frame's port at
       the decision, and sched tests it for port readiness.

A link read in the cycle of a write to the same cell returns the new link.

1.3 Shaping
-----------

The following table gives the timing of the shaper interface.

.. list-table::
   :header-rows: 1

   * - Interface
     - Producer to consumer
     - Rule
   * - ``charge``
     - sched to shp
     - Never in two consecutive cycles. The length excludes the per-frame
       overhead, which shp adds from its own per-port register. One register
       holds the length plus the charged port's overhead, and the port, site
       and service buckets all take the charge from it.
   * - ``port_cir_ok``, ``port_pir_ok``
     - shp to sched
     - Flops. Reflect a charge presented in cycle *t* from *t* + 2 on, and
       an express charge from *t* + 1 on. shp registers the charge before
       the bucket adders, which the port's next pick allows because it comes
       two cycles after the commit at the earliest (section 3.1).
   * - ``site_*_ok``, ``service_*_ok``
     - shp to sched
     - Flops. Reflect a charge presented in cycle *t* from *t* + 2 on, and
       every refresh of the node.
   * - ``xcharge``, ``xcap_ok``
     - deq and shp
     - At most one a cycle. It charges the express cap bucket and the port
       PIR bucket. ``xcap_ok`` reflects it from *t* + 1 on.

1.4 Register access
-------------------

bqt_regs moves one access at a time from the APB domain to the core and
presents it to the owning unit as ``csr_req``. The request is held until the
unit raises ``csr_rsp.done`` for one cycle, no earlier than the cycle after the
request first appears. Each unit answers within 64 cycles under any traffic.
Flop registers answer in the next cycle, and in the second cycle in bqt_adm,
which registers its decode. Tables in RAM wait for a spare access slot of the
unit. Windows 6, 7 and 12 to 15 are answered with an error by the bridge
itself.

1.5 Top level
-------------

Each reset input passes through a two-stage synchronizer (``bqt_reset_sync``)
in its own domain, so assertion is asynchronous and release is synchronous.
After the core reset each unit sweeps its RAM-held state and then raises
``init_done``, which stays high until the next reset. The top level registers
the AND of these as ``core_ready``. bqt_regs carries it to STATUS.ready, and
bqt_adm keeps ``s_axis_tready`` low until it is set.

``pfc_pause`` is registered once at the top level, and both sched and deq use
that copy, so the two units never see different pause vectors in one cycle.
``credit_return`` goes to deq for the credit counts and to sched for the port
rates without a register.

2. Where the rules are kept
===========================

Several rules of the specification span units. Each is enforced in one place,
as given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Rule (specification section)
     - Unit
     - Mechanism
   * - Room in the descriptor FIFOs is never an eligibility term (6.2, 6.3)
     - sched
     - Port readiness counts the descriptors and cells issued at commit and
       returned by ``desc_pop``, per port and priority. An assertion checks
       at every commit that the FIFO has room.
   * - Pause applied again at frame start (5.3, 6.4)
     - deq
     - Each port keeps the priorities of its waiting descriptors in arrival
       order. A frame start takes the oldest whose priority is not paused in
       the registered pause vector.
   * - One release a slot (4.6)
     - deq
     - The read grant holds back a last-cell read in the cycle after another
       (``bqt_deq_cov_last_held_back``).
   * - Frame start at the grant of the first cell read (5.3)
     - deq
     - The express or scheduled choice, the pause test and the express
       charge are made in the grant cycle, which needs a credit.
   * - Deficits charged only in the excess state (6.3)
     - sched
     - The commit charges a site or service deficit only when the pick
       recorded its excess state.
   * - Express frames charged to the port PIR bucket (7.2)
     - shp
     - ``xcharge`` takes the express cap and port PIR buckets in one update,
       beside a scheduled charge of the same port.
   * - Express entries and port shares (4.1, 4.7)
     - adm
     - The entry and the share are tested and reserved at the decision, and
       ``xfree`` from deq returns the entry when the express frame starts.
   * - Credits across a core reset (5.2, 9)
     - deq
     - PORT_CTRL resets with every port disabled. The write that sets enable
       loads the credit count with the limit.

3. Scheduler
============

3.1 Decision pipeline
---------------------

A decision takes seven cycles from the port pick to the table writes, and a
new decision starts every slot. The stages are given in the following table,
with cycle *t* the first cycle of the site stage.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - *t* - 1
     - P
     - Port pick from readiness terms registered in the cycle before, the
       pause sample taken
   * - *t*, *t* + 1
     - S1, S2
     - Site search in groups of 16, then the pick and the site table read
   * - *t* + 2, *t* + 3
     - V1, V2
     - Service search in groups of 32, each group registering the queue
       vectors of its winners, then the pick among groups, the service table
       read and the head request
   * - *t* + 4
     - Q
     - Strict priority, then DWRR from the queue pointer, with the head
       lengths
   * - *t* + 5
     - C1
     - Pop, shaper charge, descriptor count, site work rewrite, deficits
       less the frame length
   * - *t* + 6
     - C2
     - Deficit charges, turn ends, site and service table writes, site
       pointers, port free

The port's next pick can be in cycle *t* + 7. The readiness terms registered
in *t* + 6 already count the commit's descriptor and cells, and the port PIR
conformance reflects the charge from *t* + 7 on. The work of the committed
site is left out of its port's registered work vector in *t* + 7 and offered
to the pick apart, with the conformance of that site and service after their
charge. The readiness test therefore sees the previous decision as done.

The queue manager returns the descriptor four cycles after the pop, in
*t* + 9, and the port's descriptor FIFO shows it in *t* + 10. The dequeue
engine registers its offers, so the first cell read can be granted in
*t* + 11 and the start reaches ``desc_pop`` in *t* + 13. The port stage
registers the return and then the readiness terms, and a pick in *t* + 15 is
the first to see the start. A port that has just started a frame thus waits
16 cycles at least before a frame decided in response can start. The frames
that K and L let it hold must cover that time (section 6.5 of the
specification).

The commit decides pop and charge on the live pause of its port and priority,
which is taken through a one-hot select registered in Q. The deficits of the
site, service and queue are registered in C1 both as read and less the frame
length, and C2 picks one by the charge. The pause therefore never reaches an
adder.

Each service and each site has a count of owed turns (section 6.3 of the
specification), held in two flops as waiting and spare. The site and service
stages each keep their counts in an instance of ``bqt_sched_owed``, which
differs between them only in the number of children and the index width. The pick searches
three groups of candidates, committed, waiting and eligible children, and the
last two from the excess pointer. A waiting pick that is not also the first
eligible child from the pointer travels with the decision as out of turn, and
the commit then leaves the parent's excess pointer unchanged. C2 sends the old excess pointer, the child served, the
parent's range and the turn's end to the stage that owns the counts. One
cycle later every child in that range from the old pointer up to the served
child gains a turn if it had work and was shaped out (section 6.3 of the
specification) when the decision searched its parent, and the count of the served child is lowered or
cleared. Each child keeps that state in a flag, written in S1 for sites and
V1 for services for every child in the searched range, and the site stage
keeps the site range that each port's S1 searched for its marks. A topology
write while the decision is in flight therefore moves none of its marks. The
children passed are taken in search order from the old pointer, with wrap, up
to but not including the served child, and there are none when the served
child is at the old pointer. A port has one decision in flight, so no other
search writes the flags of its children before the decision's commit marks
them. The counts are seen from *t* + 8, before the next S1 and V1 of the
port.

A site that is not owed a turn joins its port's waiting candidates in S1
while it is eligible, its owed work (section 3.2) holds an unpaused priority and its bit of
``credit`` is set. ``credit`` holds one bit per site, set while the site's
deficit is positive. C2 writes it with every site state write, from the
deficit written, and it resets to ones because the reset sweep writes a
positive deficit. The site pick carries each site's own owed flag as data,
so a waiting pick out of turn whose flag is clear is a visit for owed
services (``owed_visit``). V2 of a visit takes only the waiting pick, and
finds no service when no owed service is eligible, which counts as a miss.
C2 of a visit takes the frame from the site's deficit, ends no turn of the
site even when the site empties, and writes no port pointer, so no site is
marked by it. In a steady configuration the deficit is positive when the
visit is picked, because only decisions of the same port write it, and the
overdraft is at most one frame.

A site's work for its owed turns is a bitmap of the sites that hold a frame
in any service. ``bqt_sched_elig`` keeps it beside the work per priority,
from the same sweeps, enqueues and commit rewrites, but without the
conformance of the services. A site with frames is shaped out when its PIR
bucket is negative or its work per priority, which counts only conforming
services, is empty.

The pointers and the site's service range are decoded by group and by lane
before the searches of S1 and V1, so that no bit of them drives a compare in
every slot. In V1 they come from the site table read, late in the cycle.

The head request and the service table read leave from the pick of V2 rather
than from a register. A registered request would bring the head lengths and
the service state a cycle later. The commit would then either have to pass
the head response to the shaper's bucket adders within one cycle, or move to
*t* + 6, when the port PIR conformance would not yet show the charge at the
port's next pick.

3.2 Work bitmaps
----------------

``bqt_sched_elig`` keeps the work that the port and site picks search. The
site work bitmap holds one bit per site and priority, which is set while a
service whose parent is the site conforms to its PIR and has a non-empty
queue of that priority under ``prio_map``. The site frame bitmap holds one
bit per site, which is set while any service of the site holds a frame,
whatever its conformance. The site owed-work bitmap holds one bit per site
and priority, which is set while a service of the site that is owed a turn
(``service_owed``) conforms to its PIR and has a non-empty queue of that
priority under ``prio_map``. Each port has a work vector per priority, which is
the OR of the work of the sites from ``port_first`` to ``port_last`` whose
``site_pir_ok`` is set.

Enqueues and a sweep of the parent table set bits, and only the commit of a
decision at a site clears them. A bit can therefore stay set after its work
is gone. The site is then picked, its service search finds nothing, and the
commit of that miss rewrites the site. The events that write the site
bitmaps are given in the following table, with cycle *t* the cycle of the
event.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Event
     - Bits written
     - Seen in the bitmaps
   * - Enqueue
     - ``enq_note`` in *t* reads the parent of the queue's service in *t*,
       which returns in *t* + 1. The parent site's frame bit is set, and its
       work bit of the queue's priority (``prio_map`` of *t*) is set if the
       service conforms in *t* + 1. Nothing is set when the service has a
       decision in Q, C1 or C2 in *t* + 1.
     - From *t* + 2
   * - Sweep
     - One word of 16 services is read from the sweep copy of the parent
       table in *t*, and the parents return in *t* + 1. Word *w* holds
       services 16\ *w* to 16\ *w* + 15, and the words are read in order from
       0 to 63 and then from 0 again. For each service, the work bits of its
       non-empty priorities are set if it conforms, the owed-work bits of
       the same priorities if it is also owed a turn, and the frame bit if
       it holds a frame, all as shown in *t*. A service with a decision in
       Q, C1 or C2 in *t* is left out, and for the owed work also one in
       C3.
     - From *t* + 2
   * - Commit rewrite
     - In C1 of a decision that found a site, the site's work and frame
       bits are replaced by ``site_rewrite``, and its owed-work bits are
       cleared. The work is that of the other services of the site as shown
       in Q, plus the served service's work after the pop when the service
       conforms in C1. The frame bit is set when any service of the site
       holds a frame after the pop. A miss rewrites the site from all its
       services.
     - From C2
   * - Conformance correction
     - In C3, the bits of ``service_only`` (priorities that only the served
       service provided after the pop) are cleared if the service does not
       conform in C3. A bit that a sweep or an enqueue set at the site in C1
       or C2 is kept.
     - From C4

The sweep advances one word a cycle from the end of the reset sweep. A cycle
in which a register access takes the sweep's read port (``sweep_stall``)
sets nothing from the sweep, and the same word is read again in the next
cycle. In C4 of a visit the word of the visited service is read in place of
the sweep's word (``reread``), which sets its bits as any sweep read does,
and the sweep's word waits a cycle. Decisions are a slot apart, so re-reads
take at most every other cycle. A pass thus takes 64 cycles plus the stalled
and re-read cycles.

The sets of a cycle are added to a rewrite or a correction of the same site
in that cycle. A rewrite replaces a correction of the same site in the same
cycle, which never happens in operation because decisions of one port are
eight cycles apart.

Enqueues set no owed work. A service that was empty is owed no turn, and a
new priority of a service that is owed a turn waits for the sweep. The owed turns of the served service change in C3, one cycle after
its conformance and queues have caught up, so the sweep leaves it out of the
owed work for one cycle more. The commit clears the owed work of its site
because the served service's owed turns are not yet known in C1. The sweep
restores the bits of every service still owed within one pass, and a
recompute from the other services would cost the service search of V1 its
timing. A visit is followed by the re-read of its service's word, so that a
visited service that still conforms can be visited again by the port's
decision after next rather than a pass later.

Sweeps and enqueues leave out the service of a decision in Q, C1 or C2. Its
queue and shaper state lag the commit by two cycles (section 1.2 and
section 1.3), so a set from it in those cycles could restore a priority that
the pop emptied, or keep a bit from before the charge. The served service's
work after the pop comes from the queue vector taken in V1, so an enqueue to
it after V1 is left to the sweep. The correction applies the conformance
after the charge, which reaches ``service_pir_ok`` in C3.

The port vectors are registered from the site bitmaps and the conformance of
the cycle before, as given in the following table. The site in C2 is left
out of ``port_others`` and offered apart in C3.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Value in cycle *t* + 1
   * - ``port_others``
     - OR of the site work of the port's sites whose ``site_pir_ok`` is set
       in *t*, without the site of a decision in C2 in *t*
   * - ``port_held_keep``
     - For the port whose range holds the site in C2 in *t*, the site's work
       with the sets of *t*, less the bits that the correction may clear.
       Zero for the other ports and when no decision is in C2.
   * - ``port_held_clear``
     - For the same port, the bits of that work that the correction may
       clear. Zero otherwise.
   * - ``held_site_ok``, ``held_service_ok``
     - Live ``site_pir_ok`` of the site in C3 and ``service_pir_ok`` of the
       served service in C3. Zero when no decision is in C3 or, for the
       service, when the decision found none.

The longest lag of each bit behind the state it reflects is given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Change
     - Bit follows
   * - Enqueue to a service without a decision in Q, C1 or C2
     - Exactly from *t* + 2, with *t* the cycle of ``enq_note``
   * - Enqueue to a service in decision, a service that regains its
       conformance, a new ``prio_map`` or a new parent
     - Two cycles after the sweep's next read of the service outside a
       decision, which is within one pass unless a decision of the service
       falls on that read
   * - Queue emptied by a pop
     - From C2 of the decision that popped it
   * - Service conformance lost by its charge
     - From C4 of the same decision
   * - Any other loss of work
     - At the next commit at the site
   * - Owed work of the site of a commit
     - Cleared from C2 of the decision, and set again two cycles after the
       sweep's next read of each service still owed, from C4 on for the
       served service. After a visit that read is the re-read in C4, seen
       from C6
   * - Owed work of a service that becomes owed, or conforms again
     - Two cycles after the sweep's next read of the service, within one
       pass
   * - Site bitmaps in ``port_others``
     - One cycle later, so the correction reaches ``port_others`` in C5

3.3 Port stage
--------------

The port stage keeps, per port and priority, the descriptors and cells issued
at C1 and not yet returned by ``desc_pop``. A return is registered before it
reaches the counts, which keeps the dequeue engine's logic out of the count
adders, and the sums take the registered return off the counts so that it
counts as early as an unregistered one. Every cycle the sums of the counts
over the priorities not paused are compared with K and L and with the port
rate, and the results are registered together with the pause vector they
used. The
pick masks with that registered pause ORed with the live vector, so a
priority that the sums left out is never picked. A late return only holds a
port back for a cycle.

The rate of each port is the count of its ``credit_return`` pulses in the
latest 256-cycle window, and its frame rate the count of its ``desc_pop``
returns in the same window. The frame rate has 7 bits, because a port can
start at most one frame every four cycles. A ready port is urgent when 16
times its waiting cells is below its rate. With the values of the
specification (K = 3, L = 5) a 25 Gb/s port of 64 or 65-byte frames is urgent
while at most one frame waits, and 1 and 10 Gb/s ports only when their FIFOs
are empty.

The rank matrix holds one bit for each ordered pair of ports, set when the
second port's frame rate is more than a quarter above the first's. The
compares take the counts of a window as they are registered, so the matrix
changes in the same cycle as the rates and the pick reads only flops. The
pick takes the urgent ports, or else the ready ports, keeps those that no
other port of the group outranks, and takes the next of them in round robin
from the group's own pointer. Keeping a port costs an AND of the group with
the port's row of the matrix and a 16-input OR ahead of the round robin. The
found flags come straight from the groups, because the rank never empties a
group. A pointer moves only in a pick slot, so the mask of the ports at or
after it is registered in the other cycle of the slot.

The terms of a port's readiness at P are given in the following table.

.. list-table::
   :header-rows: 1

   * - Term
     - Source
     - Timing
   * - Enabled, reset sweep done
     - PORT_CTRL, table sweep
     - Flops, read directly
   * - No decision in flight
     - In-flight flag, cleared by C2
     - Flop
   * - Fewer than K descriptors and L cells
     - Counts summed over unpaused priorities
     - Registered in the cycle before
   * - Urgent
     - Cells of those priorities against the rate
     - Registered in the cycle before
   * - Rank
     - Frame rates of the latest window
     - Registered at the window end
   * - PIR conformance
     - ``port_pir_ok``
     - Live
   * - Work of the other sites
     - Site work vectors of the port's range, without the site in C2
     - Registered in the cycle before
   * - Work of the site in C3
     - Bits that stay, and bits that only the served service provided
     - Registered in C2, gated by the live conformance of the site, and of
       the service for the second part

Every work term is masked by the pause before it is combined with the
conformance bits, which are the last inputs of the pick. The site and service
in C3 are held one-hot from C2, so their bits of ``site_pir_ok`` and
``service_pir_ok`` are taken by an AND-OR rather than a select from an index.

The queue vector of the picked service comes from the group registers of V1
rather than from a select of all 8,192 non-empty bits after the pick. It is
one cycle older than the pick, which is safe because a service is popped only
by decisions of its own port, and the previous one committed two cycles before
V1.

The site, service and queue stages mask with the pause sample of the decision
ORed with the live ``pfc_pause`` of its port.

3.4 Read grant
--------------

The dequeue engine grants one cell read a cycle among the ports that offer
one. Ports whose credit count is above half their limit form the hungry
group, which is served first. A port that is sending at its rate holds few
credits, so the preference goes to ports whose MAC FIFO is running low. An
offer of a last cell in the cycle after a last-cell grant is removed before
the groups are formed, so the grant passes to another port rather than being
lost.

At exactly line rate the 10 Gb/s ports also run shallow MAC FIFOs and join
the hungry group. A 25 Gb/s port of 65-byte frames needs two reads every 9.8
cycles against the limit of one every four, so it can lose less than one read
opportunity per frame. Round robin alone among the hungry ports takes more
than that from it, and the grant therefore ranks the ports by read rate.

Each port counts its granted reads in a 256-cycle window, from the grant
registered one cycle later. The count has 7 bits, because a port is read at
most 64 times a window. At the end of a window the count becomes the port's
read rate. In the first cycle of the next window a rank matrix is loaded from
the registered rates, with one bit for each ordered pair of ports, set when
the second port's rate is more than a quarter above the first's. The compares
thus run from flops to flops, and the grant reads only flops of the matrix.
When the hungry group is served, the grant keeps its ports that no other
port of the group outranks, which costs an AND of the group with the port's row of the matrix
and a 16-input OR, and takes the next of them in round robin. The other
group is served in plain round robin. The rank is acyclic, so it never
empties a group, and the grant-valid flag still comes straight from the
eligible ports.

When the hungry group is served, its offers of last cells are granted ahead
of its other offers. A last-cell read can take only a cycle that does not
follow another one, while a first or middle cell can take any cycle, so the
other reads are left for the cycles after a last-cell grant. In plain round
robin the reads of four 25 Gb/s ports of 65-byte frames can settle into 8
grants in 10 cycles, which is one frame in 10 cycles a port against the 9.8
that the line needs. The port pick holds such a pattern, because its decision
loop waits on the frame start (section 6.5 of the specification). The four
ports can be read 8 times in 9 cycles, with last cells in cycles 0, 2, 4 and
6 and first cells in cycles 5, 7, 8 and 1. The other group keeps plain round
robin, because the same order there moves the frame starts of shaped services
on ports that hold enough credits, which can cost them peak-rate windows.

The hungry last-cell offers and their OR are formed beside the group select,
so the order adds one 2:1 multiplexer ahead of the rank on the grant path.
Grants to last-cell offers of the hungry group move a round robin pointer of
their own, and all other grants move a second one. While a hungry port offers
a cell that no port of the group outranks, it is passed over by at most 15
grants that move the same pointer. Of any two consecutive cycles, at least
one grants no last cell and at least one can grant a last cell, so the port
is granted within about 32 cycles whatever kind of cell it offers.
``bqt_deq_last_first`` checks the order and ``bqt_deq_round_robin_bound`` the
15 grants.

4. Memories
===========

The RAMs of the full-size configuration are listed in the following table.
Each is an instance of ``bqt_ram_sp`` (SP, one port) or ``bqt_ram_1r1w``
(1R1W, one read and one write port), given in logical words and bits. The
RAM wrappers map them onto macros, and several narrow 1R1W arrays are packed
into one wider macro. The post-reset sweep writes every RAM that is read
before traffic writes it (free lists, queue state, head copies, counts,
averages, QCFG, scheduler and shaper tables, per-queue statistics). The cell
data, packet, attribute, link, skid and FIFO RAMs are always written before
they are read.

.. list-table::
   :header-rows: 1
   :widths: 12 20 14 8 8 38

   * - Unit
     - Instance
     - Words x bits
     - Copies
     - Ports
     - Content
   * - ``bqt_adm``
     - ``u_skid``
     - 16 x 615
     - 1
     - 1R1W
     - Skid buffer, one beat and its ``tuser`` an entry
   * - ``bqt_adm``
     - ``u_qcfg``
     - 8,192 x 10
     - 1
     - SP
     - QCFG per queue
   * - ``bqt_adm``
     - ``u_count``
     - 8,192 x 15
     - 1
     - 1R1W
     - Cell count per queue
   * - ``bqt_adm``
     - ``u_average``
     - 8,192 x 23
     - 1
     - SP
     - WRED average per queue
   * - ``bqt_calloc``
     - ``u_fifo``
     - 2,048 x 11
     - 8
     - 1R1W
     - Free list of each bank
   * - ``bqt_cbuf``
     - ``u_bank``
     - 2,048 x 512
     - 8
     - SP
     - Cell data, one bank each
   * - ``bqt_qm``
     - ``u_state``
     - 8,192 x 57
     - 1
     - 1R1W
     - Head, head length, tail and frame count per queue
   * - ``bqt_qm``
     - ``u_packet``
     - 16,384 x 28
     - 1
     - SP
     - Next frame and length, indexed by first cell
   * - ``bqt_qm``
     - ``u_attr``
     - 16,384 x 25
     - 1
     - SP
     - Frame attributes, indexed by first cell
   * - ``bqt_qm``
     - ``u_next``
     - 16,384 x 14
     - 1
     - 1R1W
     - Next-cell link
   * - ``bqt_qm``
     - ``u_copy``
     - 1,024 x 15
     - 8
     - 1R1W
     - Head length and more-than-one bit, one copy per queue index
   * - ``bqt_sched``
     - ``u_site_cfg``
     - 256 x 40
     - 1
     - 1R1W
     - Site service range and quantum
   * - ``bqt_sched``
     - ``u_site_state``
     - 256 x 41
     - 1
     - 1R1W
     - Site pointers and deficit
   * - ``bqt_sched``
     - ``u_service_cfg``
     - 1,024 x 140
     - 1
     - 1R1W
     - Service and queue quanta
   * - ``bqt_sched``
     - ``u_service_state``
     - 1,024 x 150
     - 1
     - 1R1W
     - Service and queue deficits and queue pointer
   * - ``bqt_sched``
     - ``u_parent``
     - 1,024 x 8
     - 1
     - 1R1W
     - Service parent
   * - ``bqt_sched``
     - ``u_sweep``
     - 64 x 128
     - 1
     - 1R1W
     - Service parents, 16 a word, for the sweep
   * - ``bqt_shp``
     - ``u_int_ram``
     - 16 x 352
     - 2
     - 1R1W
     - Site bucket levels, eight nodes a word
   * - ``bqt_shp``
     - ``u_frac_ram``
     - 16 x 416
     - 2
     - 1R1W
     - Site bucket fractions
   * - ``bqt_shp``
     - ``u_shape_ram``
     - 16 x 832
     - 2
     - 1R1W
     - Site rates and bursts
   * - ``bqt_shp``
     - ``u_int_ram``
     - 32 x 352
     - 4
     - 1R1W
     - Service bucket levels, eight nodes a word
   * - ``bqt_shp``
     - ``u_frac_ram``
     - 32 x 416
     - 4
     - 1R1W
     - Service bucket fractions
   * - ``bqt_shp``
     - ``u_shape_ram``
     - 32 x 832
     - 4
     - 1R1W
     - Service rates and bursts
   * - ``bqt_deq``
     - ``u_desc_ram``
     - 512 x 38
     - 1
     - 1R1W
     - Descriptor FIFOs, 4 entries per port and priority
   * - ``bqt_deq``
     - ``u_express_ram``
     - 256 x 105
     - 1
     - 1R1W
     - Express FIFOs, 16 entries per port, with timestamps
   * - ``bqt_regs``
     - ``u_ram`` (in count)
     - 8,192 x 64
     - 1
     - 1R1W
     - Accepted and dropped frames per queue
   * - ``bqt_regs``
     - ``u_ram`` (out count)
     - 8,192 x 80
     - 1
     - 1R1W
     - Sent frames and bytes per queue

Flops hold the rest of the state, among them the egress FIFO of eight beats,
the port and express cap buckets, the pool and pair counts, the port and drop
statistics and every register that is not a table.

No read leaves its array at any configuration. An array whose entry count is
not a power of two is read through a copy padded with zeros to every value of
its index, and a RAM wrapper whose depth is not a power of two reads the rows
past its depth as zero and never writes them. Where only a decode or a
configuration rule keeps an index below the entry count, an assertion checks
it.
