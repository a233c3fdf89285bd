Corrientes-TSN interface specification
======================================

Design
------

Corrientes-TSN is a store-and-forward, shared-buffer Ethernet switch core with eight
ports. Frames arrive on 64-bit AXI4-Stream MAC client interfaces and are written into a
buffer of 4,096 cells of 64 bytes while a shared lookup stage classifies them. A decision
pipeline drops each frame or enqueues one copy per destination port and traffic class.
Each port sends its copies on two AXI4-Stream masters, one for express and one for
preemptable traffic. All traffic tables and registers have an admin view, written through
the APB4 configuration port, and an operational view, used by the datapath. A commit
switches every operational view in one cycle at a programmed PTP time.

::

    rx[p] --> front end --- cells ---> cell buffer --- cells ---> egress contexts --> tx_e[p]
               |  ^  |                (4,096 x 64 B)             (2 per port)    --> tx_p[p]
          keys |  |  | frame record                                   ^
               v  |  v                                                |
       lookup stage  decision pipeline --> queue manager --> port scheduler --> hold_o[p]
       (stream id, FDB, VLAN, stream configuration)

    APB --> registers, table engine, commit engine <-- ptp_time_i
                            |
                          irq_o

Everything runs on one clock (``clk_i``, 320 MHz) and one reset (``rst_ni``). The block
does not compute or check the frame check sequence and does not pad. The MAC strips the
FCS on receive, and appends it and pads on transmit.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Value
   * - Ports
     - 8, with ports 0 and 1 at 10 Gb/s and ports 2 to 7 at 1 Gb/s (reset value of
       PORT_SPEED)
   * - Traffic classes
     - 8 per port, class 7 has the highest priority
   * - Buffer
     - 4,096 cells of 64 bytes (2 Mbit)
   * - Frame length
     - 14 to 2,048 bytes without FCS (working limit set by MAX_FRAME_LEN)
   * - Stream handles
     - 1,024
   * - Stream identification table
     - 2,048 slots (4 ways of 512) and a stash of 8
   * - Forwarding database
     - 8,192 slots (4 ways of 2,048)
   * - VLAN table
     - 4,096 entries
   * - Commit lead
     - 4,000 ns
   * - Counters
     - 20 per port, 32 bits, wrapping

Ports
-----

Port arrays are packed and indexed by port number. Port ``p`` uses ``rx_tdata_i[p]``,
``tx_e_tvalid_o[p]`` and so on.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 22 8 10 60

   * - Name
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 320 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``ready_o``
     - out
     - 1
     - the block is out of reset and initialized
   * - ``rx_tdata_i``
     - in
     - 8 x 64
     - ingress data, byte ``i`` of a beat in bits ``8i+7:8i``
   * - ``rx_tkeep_i``
     - in
     - 8 x 8
     - ingress byte enables
   * - ``rx_tlast_i``
     - in
     - 8
     - last beat of a frame
   * - ``rx_tuser_i``
     - in
     - 8
     - frame error from the MAC, valid with ``rx_tlast_i``
   * - ``rx_tvalid_i``
     - in
     - 8
     - ingress beat valid
   * - ``rx_tready_o``
     - out
     - 8
     - equal to ``ready_o`` on every port
   * - ``tx_e_tdata_o``
     - out
     - 8 x 64
     - express data
   * - ``tx_e_tkeep_o``
     - out
     - 8 x 8
     - express byte enables
   * - ``tx_e_tlast_o``
     - out
     - 8
     - last beat of an express frame
   * - ``tx_e_tvalid_o``
     - out
     - 8
     - express beat valid
   * - ``tx_e_tready_i``
     - in
     - 8
     - express beat accepted by the MAC
   * - ``tx_p_tdata_o``
     - out
     - 8 x 64
     - preemptable data
   * - ``tx_p_tkeep_o``
     - out
     - 8 x 8
     - preemptable byte enables
   * - ``tx_p_tlast_o``
     - out
     - 8
     - last beat of a preemptable frame
   * - ``tx_p_tvalid_o``
     - out
     - 8
     - preemptable beat valid
   * - ``tx_p_tready_i``
     - in
     - 8
     - preemptable beat accepted by the MAC merge sublayer
   * - ``hold_o``
     - out
     - 8
     - hold request to the MAC merge sublayer (low in this release)
   * - ``ptp_time_i``
     - in
     - 80
     - PTP time, bits 79:32 seconds, bits 31:0 nanoseconds
   * - ``paddr_i``
     - in
     - 16
     - APB byte address
   * - ``psel_i``
     - in
     - 1
     - APB select
   * - ``penable_i``
     - in
     - 1
     - APB enable (access phase)
   * - ``pwrite_i``
     - in
     - 1
     - APB write
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB read data
   * - ``pready_o``
     - out
     - 1
     - APB ready
   * - ``pslverr_o``
     - out
     - 1
     - APB error, valid with ``pready_o``
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Ingress streams
~~~~~~~~~~~~~~~

Each ingress port is an AXI4-Stream slave that carries one frame after another without
FCS. The first byte of a frame (the first byte of the destination address) is in byte
lane 0 of its first beat. ``rx_tkeep_i`` must be all ones on every beat except the
``tlast`` beat, where it must be contiguous from bit 0 and not zero. A beat is accepted
when ``rx_tvalid_i`` and ``rx_tready_o`` are both high.

``rx_tready_o[p]`` equals ``ready_o`` for every port, because a MAC receive path cannot be
stalled. While ``ready_o`` is high, every beat is accepted in the cycle it is presented.
The MAC must abort a frame in progress when ``ready_o`` falls and must not expect a
beat to be taken while it is low.

``rx_tuser_i`` is sampled with ``rx_tlast_i`` and marks the frame as bad (FCS or PHY
error). It is ignored on other beats.

Each port holds at most 16 frames between their first beat and the end of their decision,
and at most 4 frames whose IP lookup has not yet been issued. A frame whose first beat
finds either limit reached is dropped as DROP_NO_BUFFER.

After ``ready_o`` rises, the beats up to and including the first ``tlast`` beat are
always treated as the tail of a frame cut by reset. They are discarded and counted once
in RX_FRAMES and once in DROP_ABORTED. A MAC model must therefore send one throw-away
frame (a short fragment ending in ``tlast`` is enough) on every port after each reset
before real traffic.

Egress streams
~~~~~~~~~~~~~~

Each port has two AXI4-Stream masters. ``tx_e`` carries the frames of express classes and
``tx_p`` those of preemptable classes (PORT_PREEMPT). Both can be active at the same
time, and the MAC merge sublayer decides which one is on the wire. Frames are sent without
FCS and without padding, with the first byte in lane 0 of the first beat. ``tkeep`` is all
ones on every beat except the last, where it is contiguous from bit 0. A beat, once
valid, keeps its data and stays valid until it is accepted (AXI4-Stream rule). The
sink can hold ``tready`` low for any number of cycles, including mid-frame. The block
has no rate pacing of its own: the MAC sets the line rate through ``tready``.

Once the first beat of a frame is valid, a beat of that frame is valid in every cycle
until its ``tlast`` beat is accepted, as long as every MAC pulls no faster than its
port's line rate. The MAC therefore never underruns. Bytes of the last beat
outside ``tkeep`` are zero.

Every egress ``tvalid`` is low while ``ready_o`` is low. A frame cut by reset on egress
never gets its ``tlast``, and the MAC must discard it when ``ready_o`` falls.

``hold_o`` is low in this release, because no gate control list is built.

Time
~~~~

``ptp_time_i`` is synchronous to ``clk_i``. Bits 79:32 hold seconds and bits 31:0 hold
nanoseconds, which must stay below 1,000,000,000. The block converts it into a 64-bit
nanosecond count, the block time. The block time of cycle ``k`` is the value of
``ptp_time_i`` in cycle ``k - 3``::

    now(k) = ptp_time_i(k-3)[79:32] * 1,000,000,000 + ptp_time_i(k-3)[31:0]

The block time is the only time scale of the registers (TIME, COMMIT_TIME, COMMIT_EFF)
and of the frames' first-byte times. It normally advances by about 3.125 ns a cycle.

A sample is normal if it is in the same second as the previous one and ahead of it by 0
to 16 ns, or in the next second and ahead by at most 16 ns across the wrap. Any other
sample is a time step: a backward change, a forward change of more than 16 ns, and the
first sample after reset. On a step the block time keeps advancing by the last normal
advance while the exact value is recomputed over 49 cycles, and then takes the exact
value of the current sample. A new step during the recomputation restarts it. The first
exact value after reset is part of the initialization, so ``ptp_time_i`` must be running
for ``ready_o`` to rise. A later step does not lower ``ready_o``.

Configuration port
~~~~~~~~~~~~~~~~~~

The configuration port is an APB4 slave with a 16-bit byte address and 32-bit data.
Every access completes in its access phase (``pready_o`` high when ``psel_i`` and
``penable_i`` are high), except while the internal reset is asserted, see `Reset`_.
Read data and ``pslverr_o`` are valid in the access phase. ``pprot_i`` is ignored and
``pstrb_i`` is ignored on reads.

An access ends with ``pslverr_o`` high in these cases, and a write that ends so changes
nothing:

* the address is not in the register map, or ``paddr_i[1:0]`` is not zero;
* a write has ``pstrb_i`` other than ``4'hF``;
* a write goes to a read-only register, including every operational copy and every
  counter;
* a write goes to an admin register while a commit is armed or syncing;
* a write goes to TBL_CMD or TBL_DATA0 to TBL_DATA15 while a table command is busy;
* a write sets ARM in COMMIT_CTRL while a commit is armed or syncing.

Reads of write-only bits return zero. Unused bits read as zero and ignore writes.

Reset
-----

There is one clock domain, and ``rst_ni`` resets the whole instance. It is asynchronous
to assert and is released through a three-stage synchronizer, so the internal reset
ends on the third rising edge of ``clk_i`` after ``rst_ni`` rises. A reset:

* returns every register to its reset value and clears IRQ_STATUS;
* discards every frame in the buffer and in flight, without counting it;
* disarms a pending commit and abandons a table command;
* starts the initialization sweep, which clears the tables (both views), the counters and
  the queue state, and sets VLAN 1 to member set and untagged set 0xFF. The sweep takes
  at least 4,097 cycles.

``ready_o`` is low while the internal reset is asserted and during the sweep and the
first time conversion. It rises once all three are done and stays high until the next
reset. While it is low, ``rx_tready_o`` and every egress ``tvalid`` are low.

``pready_o`` is low while the internal reset is asserted and can stay low for up to
four cycles after ``rst_ni`` rises. An access that starts in that time waits and then
completes normally. After that, register accesses work with zero wait states, during the
sweep as well. A table command issued during the sweep is accepted and held with the
busy flag set, and it runs when the sweep ends.

Frames cut by reset are handled at both seams. On ingress, the first fragment after
``ready_o`` rises is discarded and counted as aborted (see `Ingress streams`_). On
egress, the MAC drops the frame it has open when ``ready_o`` falls, so no beat sent
after reset is appended to a frame started before it.

Frame handling
--------------

Parsing
~~~~~~~

The parser reads the frame as received. Offsets are in bytes from the first byte, and a
header counts only if every byte of it is in the frame. The walk is: an outer VLAN tag,
an inner VLAN tag if the outer one is present, an optional R-TAG, then the EtherType that
selects IPv4 or IPv6.

.. list-table:: Header recognition
   :header-rows: 1
   :widths: 18 82

   * - Header
     - Rule
   * - Outer VLAN tag
     - TPID 0x8100 or 0x88a8 at bytes 12 and 13, tag control at bytes 14 and 15
   * - Inner VLAN tag
     - TPID 0x8100 or 0x88a8 at bytes 16 and 17 after an outer tag, carried but not
       classified
   * - R-TAG
     - EtherType 0xF1C1 after the tags (at byte 12 if untagged), then 2 reserved bytes and
       the 16-bit sequence number, then the next EtherType
   * - IPv4
     - EtherType 0x0800, version 4, IHL of at least 5 and the 20 fixed header bytes in
       the frame
   * - IPv6
     - EtherType 0x86DD, version 6 and the 40 header bytes in the frame
   * - Transport ports
     - protocol (IPv4) or next header (IPv6) 6 or 17, IPv4 fragment offset 0 (MF is
       ignored), and the 4 port bytes in the frame at the IP header start plus IHL * 4
       (IPv4) or plus 40 (IPv6). IPv6 extension headers are not followed.

The fields taken into the keys are encoded as follows. A field that is not present is
zero.

.. list-table:: Key field encoding
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Encoding
   * - MAC address
     - the first byte on the wire in bits 47:40 (DA is bytes 0 to 5, SA bytes 6 to 11)
   * - VID, PCP, DEI
     - from the tag control field, which is big-endian like every 16-bit header field
   * - IPv4 address
     - header bytes 12 to 15 (source) and 16 to 19 (destination), first byte in bits
       31:24, bits 127:32 zero
   * - IPv6 address
     - first byte in bits 127:120
   * - DSCP
     - bits 7:2 of IPv4 header byte 1, or of the IPv6 traffic class
   * - Protocol
     - IPv4 protocol, or IPv6 next header
   * - Ports
     - big-endian source and destination port

Classification
~~~~~~~~~~~~~~

The classified VID is the outer tag's VID, or the port's PVID if the frame is untagged
or the outer VID is 0 (priority tag). The classified PCP and DEI come from the outer tag,
or are the port's default PCP and 0 when there is no tag.

A frame is bound to the version (operational view) in force in the cycle its first beat
is accepted, see `Commit`_. Every lookup of the frame and every per-frame setting (PVID,
default PCP, VLAN filter enable, learning enable, priority map and MAX_FRAME_LEN) comes
from that version, even when a flip happens before the frame's decision.

Stream identification looks up to three keys in TBL_SID. Each key has all the fields of
``sid_key_t``, ``vid`` is the classified VID, and fields that its method does not use
are zero.

.. list-table:: Stream identification keys, in falling precedence
   :header-rows: 1
   :widths: 15 85

   * - Method
     - Fields
   * - IP (0)
     - ``mac`` = destination address, ``vid``, ``ipv6``, ``src_ip``, ``dst_ip``,
       ``dscp``, ``protocol``, ``src_port``, ``dst_port`` (IPv4 and IPv6 frames only)
   * - DEST (1)
     - ``mac`` = destination address, ``vid`` (null stream identification, and active
       destination identification when the stream's ``rewrite_en`` is set)
   * - SOURCE (2)
     - ``mac`` = source address, ``vid``

A frame that matches more than one key takes the stream handle of the key highest in the
table above. Matching is exact on every field. A frame that matches none has no stream:
no stream filter applies and no stream edit is made.

Active destination
~~~~~~~~~~~~~~~~~~

When the frame's stream has ``rewrite_en`` set, every copy leaves with its destination
address replaced by ``rw_da``, its VID by ``rw_vid`` and its PCP by ``rw_pcp``.
Forwarding, the VLAN checks and the class still use the received destination address and
the classified VID and PCP.

Forwarding
~~~~~~~~~~

TBL_FDB is keyed by destination MAC and classified VID (independent VLAN learning). A hit
gives the entry's port set: one port for a learned entry, the port mask of the frame's
view for a static entry. A static entry that is not valid in the frame's view does not
hit, and one with an empty mask drops the frame as DROP_NO_DEST. A miss, including a
group address (broadcast or multicast) without an entry, floods to the member set of the
classified VID.

The destination set is the forwarding result (or the flood set) AND the member set of the
classified VID, without the ingress port. An empty set drops the frame as DROP_NO_DEST.

If the ingress port has VLAN filtering enabled (PORT_VLAN bit 16) and is not in the
member set of the classified VID, the frame is dropped as DROP_VLAN_FILTER.

Decision and drops
~~~~~~~~~~~~~~~~~~

Every frame that enters is counted once in RX_FRAMES and then either passes the decision
(RX_PASSED) or is dropped for exactly one reason, counted on the ingress port. The front
end drops first, at the frame's ``tlast``:

.. list-table:: Front-end drops, in precedence order
   :header-rows: 1
   :widths: 25 75

   * - Reason
     - Condition
   * - DROP_ABORTED
     - the fragment after ``ready_o`` rises
   * - DROP_MAC_ERROR
     - ``rx_tuser_i`` set with ``tlast``
   * - DROP_LENGTH
     - shorter than 14 bytes, or longer than MAX_FRAME_LEN of the frame's version (a value
       above 2,048 acts as 2,048). A frame that passes the limit mid-frame has its
       remaining beats discarded.
   * - DROP_NO_BUFFER
     - no free cell when the frame needed one, and its remaining beats are discarded, or
       the port's frame limits were reached at its first beat (see `Ingress streams`_)

The decision pipeline then checks, in order, and the first failing check gives the
reason:

.. list-table:: Decision drops, in order
   :header-rows: 1
   :widths: 25 75

   * - Reason
     - Condition
   * - DROP_VLAN_FILTER
     - ingress VLAN filter
   * - DROP_SDU
     - the stream's ``max_sdu`` is not zero and the frame length is greater
   * - DROP_GATE_CLOSED
     - stream gate closed (not built yet, never counted)
   * - DROP_METER_RED
     - meter result red (not built yet, never counted)
   * - DROP_SEQ_DISCARD
     - sequence recovery discard (not built yet, never counted)
   * - DROP_NO_DEST
     - empty destination set

A frame that passes goes to the queue manager with its destination set. Copies refused
there are counted per egress port (see `Queuing and admission`_).

Learning and aging
~~~~~~~~~~~~~~~~~~

A frame that passes the decision teaches the forwarding database when its ingress port has
learning enabled (PORT_VLAN bit 17) and its source address is unicast. The entry key is
the source address and classified VID, and its port is the ingress port. A learned entry
is valid in both views. The learning engine reads the candidate slots again before it
writes, so one (SA, VID) pair never has two entries. No learning takes place when the
(SA, VID) key has a static entry in either view. An existing learned entry for another
port is moved to the ingress port. If all four candidate slots hold other entries and
relocation (see `Forwarding database`_) finds no room, the learn fails and LEARN_FAIL is
counted on the ingress port. Learn requests wait in a queue
of 8, and a request that finds the queue full fails in the same way. A frame whose source
address is already learned on its ingress port only renews the entry's age. Such a
refresh can be dropped under load and is never counted in LEARN_FAIL, which counts only
new or moved addresses that could not be learned.

Aging is enabled by AGE_CTRL bit 0. A learned entry gets age 3 when it is learned, and
again whenever a passing frame from a port with learning enabled carries its source
address. Every AGE_PERIOD microseconds of block time, counted from when aging is enabled,
a sweep visits every entry. A learned entry with age 0 is removed, and any other learned
entry has its age decremented, so an entry that is not refreshed is removed at the fourth
visit after its last refresh. Static entries do not age. A time step of more than 1 us
in either direction restarts the current microsecond.

A sweep takes about 2,100 cycles (at most 2,500) on an idle lookup stage, and longer
under lookup and learning load, which take priority. A sweep that falls due while one
runs starts right after it. An entry that is not refreshed is removed no earlier than
three periods after its last refresh, and no later than four periods plus one sweep plus
the learn latency after it.

The learn latency is at most 64 cycles while no request ahead in the queue relocates
entries. A relocation that moves a chain of ``n`` entries takes ``3n + 2`` RAM accesses,
each in a cycle without a lookup, and every access is served within 10 cycles.
The longest learn measured in the unit testbench, with lookups at full rate up to the
first failure, took 310 cycles.

Class and strict priority
~~~~~~~~~~~~~~~~~~~~~~~~~

The class of a copy on egress port ``p`` is ``prio_map[pcp]`` of port ``p``
(PORT_PRIO_MAP), where ``pcp`` is the classified PCP. Each port has eight queues, one
per class. Classes with their bit set in PORT_PREEMPT are preemptable and are sent on
``tx_p``, the others on ``tx_e``. The stream of a copy is taken from the operational
PORT_PREEMPT when the copy is dequeued. On each of the two streams the port sends the
head frame of the highest non-empty class, class 7 first. When a class changes stream,
its next frame waits until its frame in progress on the old stream has ended, so a flow
is never reordered.

Queuing and admission
~~~~~~~~~~~~~~~~~~~~~

A passed frame is offered to each port of its destination set. The copy for port ``p``
and class ``c`` is admitted if both hold:

* cells in queue (``p``, ``c``) plus the frame's cells is at most PORT_QUEUE_LIMIT of
  ``p``, which applies to each of the port's eight queues;
* cells in all queues of ``p`` plus the frame's cells is at most PORT_LIMIT of ``p``.

A frame occupies ``ceil(length / 64)`` cells of its received length. The cells of a copy
count against its queue and port from its admission until the scheduler dequeues it, not
until it is sent. Frames are admitted one at a time in the order they leave the decision
pipeline. A refused copy is counted as DROP_QUEUE_FULL on its egress port, and the other
copies are not affected. A frame's cells return to the free list when its last admitted
copy has been sent, or at once if no copy was admitted.

The buffer is shared, so a frame that finds no free cell while it is received is dropped
as DROP_NO_BUFFER. Up to 15 cells can still be counted in FREE_CELLS at that moment,
because cells already handed to the prefetch and to other ports are not lent.

Egress editing
~~~~~~~~~~~~~~

Every edit to a copy's bytes is decided from the configuration in force when the frame's
first beat was accepted.

.. list-table:: Edits per egress port
   :header-rows: 1
   :widths: 20 80

   * - Edit
     - Rule
   * - VLAN tag
     - If the egress port is in the untagged set of the classified VID, the outer tag is
       removed when present. Otherwise the copy carries an outer tag with the frame's PCP,
       DEI and VID (the classified values, or the active destination values): it is
       rewritten in place keeping its TPID, or inserted with TPID 0x8100 at byte 12.
   * - R-TAG
     - A frame in a stream carries an R-TAG on the ports of its stream's ``rtag_ports``
       and on no other port. A frame without a stream keeps a received R-TAG on every port.
       A kept R-TAG stays in place and its sequence number field is written with the
       frame's sequence number. An inserted R-TAG is placed after the copy's VLAN tags,
       with reserved bytes 0x0000 and the frame's sequence number.
   * - Destination address
     - replaced by ``rw_da`` when the stream has ``rewrite_en`` set
   * - Inner tag, payload
     - unchanged

The frame's sequence number is the one it was received with, or 0 when it arrived without
an R-TAG, because sequence generation is not built yet.

The length of a copy on the wire is given by ``ct_pkg::copy_len``: the received length,
minus 4 if a tag is removed, plus 4 if one is inserted, minus 6 if an R-TAG is removed,
plus 6 if one is inserted. TX_BYTES counts this length.

Ordering
~~~~~~~~

Frames of one flow, that is the same ingress port, egress port and class, leave in the
order they arrived. Between flows the order is free. Frames of two ingress ports that
meet in one queue can leave in either order, but each ingress port's frames keep their
own order.

Performance
~~~~~~~~~~~

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Value
   * - Load
     - no loss at full load on all eight ports, 64-byte and 1,518-byte unicast frames,
       20,000 frames per port
   * - Latency
     - on an idle 10G express path, the first byte leaves at most 40 cycles after the last
       byte arrives, with the other seven ports loaded and aligned
   * - Commit
     - across 200 random commits under full load, each change takes effect in the cycle of
       its effective time on every port, with no loss or duplication on unchanged streams
   * - Scheduled start
     - a scheduled frame starts within 2 cycles of its gate opening, and no frame starts
       that would run past its gate's close (applies once gate control lists are built)

Registers
---------

All registers are 32 bits wide. The port registers and MAX_FRAME_LEN are double banked
like the tables. A read of the admin address returns the admin bank, and a read-only
operational copy sits 0x80 above it in the same block. At a flip the admin bank becomes
operational, and the sync after it copies the operational bank back into the admin bank.
Per-frame settings (PVID, default PCP, VLAN filter enable, learning enable, priority map
and MAX_FRAME_LEN) bind to the frame's version. Scheduling settings (PORT_SPEED,
PORT_PREEMPT, PORT_QUEUE_LIMIT and PORT_LIMIT) act from the operational bank at the time
they are used. AGE_CTRL and AGE_PERIOD are not banked and act at once.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x43540100
     - block identifier
   * - 0x0004
     - STATUS
     - RO
     - 0
     - bit 0 ready, bit 1 commit armed, bit 2 commit syncing, bit 3 table busy
   * - 0x0008
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 commit done, bit 1 commit error, bit 2 latent error, bit 3 table done
   * - 0x000C
     - IRQ_ENABLE
     - RW
     - 0
     - enables, same bits as IRQ_STATUS
   * - 0x0010
     - TIME_LO
     - RO
     - 0
     - block time bits 31:0, whose read latches bits 63:32 into TIME_HI
   * - 0x0014
     - TIME_HI
     - RO
     - 0
     - block time bits 63:32 latched by the last TIME_LO read
   * - 0x0018
     - FREE_CELLS
     - RO
     - 4088 (idle)
     - bits 12:0 cells not yet taken by a port front end
   * - 0x0020
     - AGE_CTRL
     - RW
     - 0
     - bit 0 aging enable
   * - 0x0024
     - AGE_PERIOD
     - RW
     - 1,000,000
     - aging period in microseconds
   * - 0x0040
     - COMMIT_TIME_LO
     - RW
     - 0
     - commit time bits 31:0 (ns)
   * - 0x0044
     - COMMIT_TIME_HI
     - RW
     - 0
     - commit time bits 63:32
   * - 0x0048
     - COMMIT_CYCLE
     - RW
     - 0
     - commit cycle time (ns)
   * - 0x004C
     - COMMIT_CTRL
     - WO
     - 0
     - bit 0 ARM, bit 1 CANCEL, reads 0
   * - 0x0050
     - COMMIT_STATUS
     - RO
     - 0
     - bit 0 armed, bit 1 syncing, bit 2 last commit done, bit 3 last arm error
   * - 0x0054
     - COMMIT_EFF_LO
     - RO
     - 0
     - effective time bits 31:0
   * - 0x0058
     - COMMIT_EFF_HI
     - RO
     - 0
     - effective time bits 63:32
   * - 0x005C
     - COMMIT_COUNT
     - RO
     - 0
     - number of flips since reset
   * - 0x0080
     - TBL_CMD
     - RW
     - 0
     - bits 3:0 table (``tbl_id_e``), bits 6:4 operation (``tbl_op_e``), bit 7 view
       (0 admin, 1 operational), bit 31 start on write, busy on read
   * - 0x0084
     - TBL_INDEX
     - RW
     - 0
     - bits 15:0 index
   * - 0x0088
     - TBL_STATUS
     - RO
     - 0
     - bit 0 busy, bits 3:1 status (``tbl_status_e``), bits 31:16 result index
   * - 0x00C0 + 4k
     - TBL_DATA\ *k*
     - RW
     - 0
     - entry data word ``k`` (0 to 15), bit 0 of TBL_DATA0 is bit 0 of the entry
   * - 0x0200
     - MAX_FRAME_LEN
     - RW
     - 1522
     - bits 11:0 longest accepted frame in bytes, without FCS
   * - 0x0280
     - MAX_FRAME_LEN (oper)
     - RO
     - 1522
     - operational copy

Each port ``p`` has an admin block at ``0x1000 + 0x100 p`` and its operational copy at
``0x1080 + 0x100 p``.

.. list-table:: Port registers (offsets within the port block)
   :header-rows: 1
   :widths: 10 22 8 16 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - PORT_VLAN
     - RW
     - 0x00020001
     - bits 11:0 PVID (1), bits 14:12 default PCP (0), bit 16 VLAN ingress filter
       enable (0), bit 17 learning enable (1)
   * - 0x04
     - PORT_SPEED
     - RW
     - 0 (ports 0, 1), 1 (ports 2 to 7)
     - bits 1:0 speed (``speed_e``: 0 10G, 1 1G, 2 100M, 3 2.5G)
   * - 0x08
     - PORT_PRIO_MAP
     - RW
     - 0x00FAC688
     - bits ``3i+2:3i`` class of priority ``i`` (identity)
   * - 0x0C
     - PORT_PREEMPT
     - RW
     - 0
     - bit ``c`` set makes class ``c`` preemptable
   * - 0x10
     - PORT_QUEUE_LIMIT
     - RW
     - 512
     - bits 12:0 cell limit of each of the port's queues
   * - 0x14
     - PORT_LIMIT
     - RW
     - 1536
     - bits 12:0 cell limit of the port

The counters of port ``p`` are read-only words at ``0x2000 + 0x80 p + 4 i``, where ``i``
is the counter index of `Counters`_.

Tables
------

Tables are reached through one table access engine. Software writes TBL_INDEX and
TBL_DATA0 to TBL_DATA15, then writes TBL_CMD with the table, the operation, the view and
bit 31 set. A TBL_CMD write with bit 31 clear only stores the fields. The busy flag
(TBL_STATUS bit 0, STATUS bit 3, TBL_CMD bit 31) is set from the next cycle until the
command ends. Then TBL_STATUS holds the status and the result index, and IRQ_STATUS bit 3
is set, whatever the status. For READ and LOOKUP the response entry replaces TBL_DATA, with
TBL_DATA15 bit 31 set if the entry is valid in the view read. Other operations leave
TBL_DATA as written. Only one command is outstanding. Writes go to the admin view. The
view bit selects the view for READ and LOOKUP.

The command uses TBL_INDEX as it was when TBL_CMD was written, so TBL_INDEX can be
written again while the command is busy. The result index is the slot for the hashed
tables and the index for the direct-indexed tables, and TBL_INDEX for a command that ends
with TST_LOCKED. An index beyond the table ends with TST_BAD_INDEX and changes nothing.

An entry is laid out in TBL_DATA as the packed struct of ``ct_pkg``: the struct's first
field is at the most significant end and the struct's bit 0 is bit 0 of TBL_DATA0. Entry
bit ``n`` is TBL_DATA\ *(n / 32)* bit ``n mod 32``. Bits above the entry are ignored on
write and read as zero, except the age of a forwarding entry and TBL_DATA15 bit 31 on
READ and LOOKUP.

.. list-table:: Status codes (``tbl_status_e``)
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - TST_OK
     - done
   * - 1
     - TST_NOT_FOUND
     - DELETE or LOOKUP found no matching entry
   * - 2
     - TST_FULL
     - INSERT found no free slot
   * - 3
     - TST_BAD_INDEX
     - index out of range for the table
   * - 4
     - TST_LOCKED
     - WRITE, INSERT, DELETE or FLUSH while a commit is armed or syncing, nothing changed
   * - 5
     - TST_BAD_OP
     - table or operation not supported

.. list-table:: Tables
   :header-rows: 1
   :widths: 12 8 20 20 40

   * - Table
     - Id
     - Operations
     - Index
     - Entry
   * - TBL_SID
     - 1
     - INSERT, DELETE, LOOKUP, READ
     - slot: ``way * 512 + row``, 2048 to 2055 for the stash
     - ``sid_entry_t``, 375 bits
   * - TBL_FDB
     - 2
     - INSERT, DELETE, LOOKUP, READ, FLUSH
     - slot: ``way * 2048 + row``
     - ``fdb_entry_t``, 69 bits
   * - TBL_VLAN
     - 3
     - READ, WRITE
     - VID, 0 to 4095
     - ``vlan_entry_t``, 16 bits
   * - TBL_STREAM
     - 4
     - READ, WRITE
     - stream handle, 0 to 1023
     - ``stream_cfg_t``, 115 bits

The other table identifiers (TBL_GATE, TBL_GATE_LIST, TBL_METER, TBL_RCVY, TBL_GCL,
TBL_STREAM_CNT, TBL_RCVY_CNT) and any operation not listed for a table end with
TST_BAD_OP.

Hashing
~~~~~~~

TBL_SID and TBL_FDB have four ways, each addressed by its own H3 hash of the key. The hash
of a way uses a sequence of 32-bit words made from the way's seed, ``s(0) = seed`` and
``s(i+1) = xorshift32(s(i))``, where ``xorshift32`` applies ``s ^= s << 13``,
``s ^= s >> 17`` and ``s ^= s << 5`` in that order on unsigned 32-bit words. The row is
the XOR, over every key bit ``i`` that is set, of the low row bits of ``s(i+1)``.

.. list-table:: Hash parameters
   :header-rows: 1
   :widths: 12 28 10 50

   * - Table
     - Key bits
     - Row bits
     - Seeds of ways 0 to 3
   * - TBL_SID
     - ``sid_key_t``, 365 bits, bit 0 is ``dst_port`` bit 0
     - 9
     - 0x1f83d9ab, 0x3c6ef372, 0xbb67ae85, 0x6a09e667
   * - TBL_FDB
     - ``{vid, mac}``, 60 bits, bit 0 is ``mac`` bit 0
     - 11
     - 0x9b05688c, 0x510e527f, 0xa54ff53a, 0x3c6ef372

The candidate slot of a key in way ``w`` is ``w * 512 + row`` for TBL_SID and
``w * 2048 + row`` for TBL_FDB. A new key is placed in the lowest-numbered way whose
candidate slot is free.

Stream identification table
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The key of each slot has a valid bit per view, and the stream handle of each slot sits in
a result array with an admin and an operational bank. A key has four candidate slots, one
per way, plus the shared stash of 8 slots (2048 to 2055).

* INSERT (data ``sid_entry_t``): if the key is already held in a slot, the admin result
  of that slot is changed in place and the key is made valid in the admin view. Otherwise
  the key is written into its lowest free candidate slot and made valid in the admin view.
  When all four are taken, one resident key (tried in ways 0 to 3 in order) is moved to
  the lowest free slot among its own other candidates and the new key takes its place. If
  none can move, the new key takes the lowest free stash slot. TST_FULL if none of these
  is possible. The slot is returned in TBL_STATUS bits 31:16.
* DELETE (data ``sid_key_t`` in bits 364:0): clears the admin valid bit of the key's slot.
  TST_NOT_FOUND if no slot holds the key in the admin view.
* LOOKUP (data ``sid_key_t``): searches the selected view and returns the slot and the
  entry. TST_NOT_FOUND if the key is not valid there.
* READ (index = slot): returns the slot's key, its result and its valid bit in the
  selected view. TST_BAD_INDEX above 2055.

A slot is free when its key is valid in neither view, so a deleted key keeps its slot
until the commit that removes it from the operational view has synced. A moved key keeps
the validity and results of both views, and it is written into its new slot before its
old slot is reused, so lookups find it throughout.
Its slot number changes, so software finds a key by LOOKUP rather than by a slot it
remembers.

Any 8 keys always insert, because the stash alone holds them. Beyond that the capacity
depends on the keys: 1,024 random keys of every method, IPv6 included, insert in every
unit-test run, and the first TST_FULL comes at about 1,700 keys (over 80% of the 2,056
slots).

.. list-table:: ``sid_entry_t`` (375 bits)
   :header-rows: 1
   :widths: 18 16 10 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``stream``
     - 374:365
     - 10
     - DATA11[22:13]
   * - ``key.method``
     - 364:363
     - 2
     - DATA11[12:11]
   * - ``key.mac``
     - 362:315
     - 48
     - DATA11[10:0], DATA10[31:0], DATA9[31:27]
   * - ``key.vid``
     - 314:303
     - 12
     - DATA9[26:15]
   * - ``key.ipv6``
     - 302
     - 1
     - DATA9[14]
   * - ``key.src_ip``
     - 301:174
     - 128
     - DATA9[13:0], DATA8 to DATA6, DATA5[31:14]
   * - ``key.dst_ip``
     - 173:46
     - 128
     - DATA5[13:0], DATA4 to DATA2, DATA1[31:14]
   * - ``key.dscp``
     - 45:40
     - 6
     - DATA1[13:8]
   * - ``key.protocol``
     - 39:32
     - 8
     - DATA1[7:0]
   * - ``key.src_port``
     - 31:16
     - 16
     - DATA0[31:16]
   * - ``key.dst_port``
     - 15:0
     - 16
     - DATA0[15:0]

``sid_key_t`` is the same layout without ``stream``: 365 bits, 364:0.

Forwarding database
~~~~~~~~~~~~~~~~~~~

A key (MAC, VID) has four candidate slots, one per way. A learned entry is valid in both
views and its port mask has one bit. A static entry has a port mask per view.

* INSERT (data ``fdb_entry_t``): writes a static entry with ``ports`` as its admin port
  mask, whatever ``is_static`` holds. An existing entry for the key, learned or static, is
  reused and becomes static. A learned entry made static keeps its learned port as its
  operational mask until the next commit. TST_FULL if relocation finds no room, since a
  learned entry is moved but never evicted.
* DELETE (data ``mac``, ``vid``): removes a learned entry at once, or clears the admin
  view of a static entry. TST_NOT_FOUND if there is no entry.
* LOOKUP (data ``mac``, ``vid``): returns the slot and the entry in the selected view.
* READ (index = slot): returns the slot's entry in the selected view. TST_BAD_INDEX above
  8191.
* FLUSH (data ``ports``): removes every learned entry whose port is in ``ports``, or
  every learned entry when ``ports`` is zero. Static entries stay.

A new key, learned or inserted, takes the lowest-numbered way whose candidate slot is
free. When all four hold other keys, the engine makes room by relocation. It picks one
learned entry among the candidates and looks for a free slot among that entry's other
candidates. If there is none, it picks one of the learned entries there in turn, and so
on along a chain of at most 32 entries. The choices among learned entries are
pseudo-random, a slot is used at most once in a chain, and static entries never move.
When the chain ends in a free slot, its entries are moved one at a time, the last one
first, and the new key takes the first slot of the chain. The learn fails, or INSERT ends
with TST_FULL, only if no such chain is found.

A moved entry keeps its port, age and validity. It is written into its new slot before
its old slot is overwritten, so a key being moved is held for a few cycles in two slots
with the same contents. A frame lookup in any cycle of a relocation therefore finds every
resident key with its own result, and a frame to a moving address is never flooded.
Other learns and table commands wait until the relocation ends, so LOOKUP and READ never
see a key in two slots. A key's slot can change whenever another key is learned or
inserted, so software finds a key by LOOKUP rather than by a slot it remembers.

While a sweep of the table runs (aging, FLUSH or the sync after a commit), an entry moves
only between two rows that are both below the sweep's next row or both at or above it.
The sweep therefore visits every entry exactly once, and relocation finds room less often
while it runs.

Any four keys fit, because fewer than four other keys cannot take all four candidate slots
of a key. Beyond that the capacity depends on the keys. With random addresses and no sweep
running, learning must reach 6,963 entries (85% of the slots) before its first failure.
On three seeds of the unit testbench, with lookups at full rate, the first failure came
at 7,264 to 7,388 entries (88.6% to 90.1%).

READ and LOOKUP return a learned entry with a one-bit port mask, and the entry's age in
data bits 70:69 (TBL_DATA2 bits 6:5), just above ``fdb_entry_t``. LOOKUP returns
TST_NOT_FOUND unless the key is valid in the selected view.

.. list-table:: ``fdb_entry_t`` (69 bits)
   :header-rows: 1
   :widths: 18 16 10 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``is_static``
     - 68
     - 1
     - DATA2[4]
   * - ``ports``
     - 67:60
     - 8
     - DATA2[3:0], DATA1[31:28]
   * - ``vid``
     - 59:48
     - 12
     - DATA1[27:16]
   * - ``mac``
     - 47:0
     - 48
     - DATA1[15:0], DATA0[31:0]

VLAN table
~~~~~~~~~~

TBL_VLAN is indexed by VID. WRITE and READ take the index 0 to 4095. After reset every
VID has empty sets, except VID 1, whose member and untagged sets are 0xFF.

.. list-table:: ``vlan_entry_t`` (16 bits)
   :header-rows: 1
   :widths: 18 16 10 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``untagged``
     - 15:8
     - 8
     - DATA0[15:8]
   * - ``member``
     - 7:0
     - 8
     - DATA0[7:0]

Stream configuration table
~~~~~~~~~~~~~~~~~~~~~~~~~~

TBL_STREAM is indexed by stream handle, 0 to 1023, and is all zero after reset. In this
release ``max_sdu``, ``rewrite_en``, ``rw_da``, ``rw_vid``, ``rw_pcp`` and ``rtag_ports``
act on frames. The other fields are stored and read back.

.. list-table:: ``stream_cfg_t`` (115 bits)
   :header-rows: 1
   :widths: 22 14 8 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``rtag_ports``
     - 114:107
     - 8
     - DATA3[18:11]
   * - ``split_ports``
     - 106:99
     - 8
     - DATA3[10:3]
   * - ``split_en``
     - 98
     - 1
     - DATA3[2]
   * - ``seq_rcvy_en``
     - 97
     - 1
     - DATA3[1]
   * - ``seq_gen_en``
     - 96
     - 1
     - DATA3[0]
   * - ``rw_pcp``
     - 95:93
     - 3
     - DATA2[31:29]
   * - ``rw_vid``
     - 92:81
     - 12
     - DATA2[28:17]
   * - ``rw_da``
     - 80:33
     - 48
     - DATA2[16:0], DATA1[31:1]
   * - ``rewrite_en``
     - 32
     - 1
     - DATA1[0]
   * - ``meter``
     - 31:23
     - 9
     - DATA0[31:23]
   * - ``meter_en``
     - 22
     - 1
     - DATA0[22]
   * - ``gate``
     - 21:14
     - 8
     - DATA0[21:14]
   * - ``gate_en``
     - 13
     - 1
     - DATA0[13]
   * - ``oversize_block_en``
     - 12
     - 1
     - DATA0[12]
   * - ``max_sdu``
     - 11:0
     - 12
     - DATA0[11:0]

Commit
------

Software stages changes in the admin views: the tables TBL_SID (results and key validity),
TBL_FDB (static entries), TBL_VLAN and TBL_STREAM, the port registers and MAX_FRAME_LEN.
It then writes COMMIT_TIME and COMMIT_CYCLE and sets ARM in COMMIT_CTRL.

The engine decides an ARM with a lead of 4,000 ns, taking ``now`` as the block time of
the setup phase of the ARM write. If a table command is busy at the ARM write, the commit
waits armed and the same decision is made in the cycle after the command ends, with
``now`` of that cycle.

* If COMMIT_TIME is at or after ``now + 4000``, the effective time is COMMIT_TIME.
* Else, if COMMIT_CYCLE is zero, the arm fails. The commit is not armed, and COMMIT_STATUS
  bit 3 and IRQ_STATUS bit 1 are set.
* Else the effective time is the first ``COMMIT_TIME + N * COMMIT_CYCLE`` at or after
  ``now + 4000``.

An accepted ARM write clears COMMIT_STATUS bits 2 and 3. The first two outcomes are
visible to a read that directly follows the ARM write. In the third case the effective
time is computed one bit a cycle and is in COMMIT_EFF_LO and COMMIT_EFF_HI 67 cycles
after the ARM write, with COMMIT_STATUS bit 0 set meanwhile. Every outcome is visible
within 100 cycles of the ARM write (later if a table command was busy). COMMIT_STATUS bit
0 stays set until the flip, and COMMIT_EFF keeps its value after it. A write with both
ARM and CANCEL set arms the commit when none is armed, and ends with ``pslverr_o`` when
one is armed or syncing.

Let ``k`` be the first cycle whose block time is at or after the effective time. At the
end of cycle ``k`` the commit flips: every operational bank pointer of the tables and
registers changes and COMMIT_COUNT increments, all at one clock edge. A frame whose first
beat is accepted in cycle ``k`` or earlier uses the old version, and a frame whose first
beat is accepted from cycle ``k + 1`` uses the new one. Each frame finishes under its
version. The operational copies read over APB show the new values from cycle ``k + 1``.

After the flip the engine waits until no frame of the old version is between its first
beat and the end of its decision. It then syncs, making the admin view of every banked
table and register equal to its new operational view. COMMIT_STATUS bit 1 is set from the
flip until the sync ends, which takes about 8,200 cycles because the VLAN table is copied
at two cycles an entry. When the sync ends, COMMIT_STATUS bit 2 and IRQ_STATUS bit 0 are
set and the next commit can be armed.

While a commit is armed or syncing, admin register writes end with ``pslverr_o``, table
WRITE, INSERT, DELETE and FLUSH end with TST_LOCKED, and a second ARM ends with
``pslverr_o``. READ and LOOKUP work in either view while the commit is armed. During the
sync a READ or LOOKUP is held with the busy flag set and runs when the sync ends.
CANCEL while armed, before the flip, disarms the commit, and the admin views keep their
staged contents. A CANCEL in the flip cycle ``k`` is too late, and the commit completes.
CANCEL at any other time has no effect.

A time step does not change an armed commit's effective time. The flip happens in the
first cycle whose block time is at or after it, so a forward step past the effective time
flips at once (or when the computation ends, if the step came during it) and a backward
step delays the flip.

Counters
--------

Each port has 20 counters of 32 bits that wrap. The index ``i`` is ``port_cnt_e``.

.. list-table:: Per-port counters
   :header-rows: 1
   :widths: 6 24 70

   * - Index
     - Name
     - Counts on this port
   * - 0
     - RX_FRAMES
     - every frame or fragment that enters, including aborted and dropped ones
   * - 1
     - RX_BYTES
     - bytes of the frames counted in RX_FRAMES
   * - 2
     - RX_PASSED
     - frames handed to the queue manager with at least one destination
   * - 3
     - DROP_ABORTED
     - fragments cut by reset
   * - 4
     - DROP_MAC_ERROR
     - frames with ``rx_tuser_i``
   * - 5
     - DROP_LENGTH
     - frames too short or too long
   * - 6
     - DROP_NO_BUFFER
     - frames that found no free cell
   * - 7
     - DROP_VLAN_FILTER
     - frames refused by the ingress VLAN filter
   * - 8
     - DROP_NO_DEST
     - frames with an empty destination set
   * - 9
     - DROP_SDU
     - frames longer than their stream's maximum SDU
   * - 10
     - DROP_GATE_CLOSED
     - frames refused by a closed stream gate (not built, stays 0)
   * - 11
     - DROP_METER_RED
     - frames marked red by a meter (not built, stays 0)
   * - 12
     - DROP_SEQ_DISCARD
     - frames discarded by sequence recovery (not built, stays 0)
   * - 13
     - TX_ENQUEUED
     - copies admitted to a queue of this egress port
   * - 14
     - DROP_QUEUE_FULL
     - copies refused at this egress port
   * - 15
     - DROP_OVERRUN
     - copies discarded for the per-class maximum SDU (not built, stays 0)
   * - 16
     - TX_EXPRESS
     - copies completed on ``tx_e``
   * - 17
     - TX_PREEMPT
     - copies completed on ``tx_p``
   * - 18
     - TX_BYTES
     - bytes of the completed copies (``copy_len``)
   * - 19
     - LEARN_FAIL
     - learns from this ingress port that found no slot

Indices 0 to 12 and 19 count on the ingress port, 13 to 18 on the egress port. Events in
the same cycle are all counted. RX_BYTES adds at most 4,095 per frame. A reset clears
every counter, and counters read during the initialization sweep return their current
counts. These invariants hold once the block is idle, before any
counter wraps:

* per ingress port, RX_FRAMES equals RX_PASSED plus the sum of indices 3 to 12;
* over all ports, the sum over passed frames of their destination count equals the sum of
  TX_ENQUEUED, DROP_QUEUE_FULL and DROP_OVERRUN;
* per egress port, TX_ENQUEUED equals TX_EXPRESS plus TX_PREEMPT;
* every cell is freed once, so FREE_CELLS returns to 4,088 at idle (each port front end
  always holds the first cell of its next frame).

Concurrent requests
-------------------

.. list-table:: Outcome where requests meet
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - APB against the table engine
     - One command is outstanding. Writes to TBL_CMD or TBL_DATA while it is busy end with
       ``pslverr_o`` and change nothing. Register accesses are served while it runs.
   * - Table command against frame lookups
     - The engine takes spare RAM cycles with a guaranteed share, so every command ends.
       A lookup sees an entry either before or after a change, never a mix.
   * - Learning against lookup
     - A frame's lookup may or may not see an entry learned from a frame that passed a few
       cycles earlier. The order is free. The result is one entry per (SA, VID).
   * - Relocation against lookup
     - A lookup finds every resident key with its own port set in every cycle of a
       relocation, whichever of its two slots it meets.
   * - Two ingress ports on one queue
     - The order between ports is free, and each ingress port's order is kept.
   * - Table command against a commit
     - A modifying command while armed or syncing ends with TST_LOCKED. A command in
       flight at the ARM write completes before the effective time is computed.
   * - Commit flip against frames in flight
     - A frame whose first beat is accepted in cycle ``k`` (see `Commit`_) or earlier uses
       the old version, a later one the new version.
   * - Two copies of a multicast frame completing in one cycle
     - Both are counted and the frame is freed once, after the last copy.
   * - Counter events in one cycle
     - Every event is counted.
   * - Counter read against a counter event
     - The read returns the value before or after the event.
   * - Learning against a static INSERT of the same key
     - The result is one static entry, whichever ends first.
   * - Learning against FLUSH or the aging sweep
     - The order is free. An entry removed in the same few cycles as a frame that refreshes
       it may be learned again by a later frame.
   * - Two frames offered to one queue
     - They are admitted one after the other, each against the counts left by the other.
   * - Event setting an IRQ_STATUS bit against a write clearing it
     - The bit stays set.
   * - READ or LOOKUP in the operational view against a flip
     - The response comes from one version, before or after the flip.
   * - APB write against a commit flip
     - Admin writes are refused while armed, so the flip loads only values written before
       the ARM.

Features not built yet
----------------------

Gate control lists, credit-based shapers, the guard band, stream gates, meters, sequence
generation, sequence recovery, splitting and hold are not built in this release. Their
table identifiers answer every operation with TST_BAD_OP, their stream configuration bits
(``gate_en``, ``meter_en``, ``seq_gen_en``, ``seq_rcvy_en``, ``split_en``,
``oversize_block_en``) have no effect, their counters stay at zero, IRQ_STATUS bit 2 is
never set and ``hold_o`` is low. Every class gate is open. PORT_SPEED only sets the order
in which the lookup stage serves the ports (ports set to 10G first), because the guard
band and the shapers that also use it are not built.

Scheduling rules for the gate control list engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules bind the gate control list engine when it is built.

* Each queue head is checked against the per-class maximum SDU in force when the frame
  becomes head and again after every flip. A frame that is too long is discarded, its
  cells are freed, and it is counted as DROP_OVERRUN, so a long frame queued before a
  commit never blocks its class behind a short new window.
* A commit that leaves a port's list unwritten does not restart it. Each list has a
  written flag, only written lists start at the effective time, and an unwritten list
  carries its current entry, cycle start and remaining time across the flip.
* A frame chosen ahead of its gate stays at its queue head while it is prefetched.
  ``tvalid`` rises only when the line is free, hold permits it and a fresh gate and
  remaining-time check passes. Otherwise the prefetch is cancelled and the frame is chosen
  again later.
* On every time step (see `Time`_), which includes any forward advance of more than
  16 ns in one cycle from the normal advance plus a servo correction, every schedule
  restarts from the new time at its next cycle boundary.
* The guard band finds the time to the class gate's next close across entries, wrapping
  over the cycle, up to the longest frame time at the port speed. While a commit is
  pending, the effective time counts as a close for every class that the new list does not
  keep open.
* An effective time that falls mid-cycle is reached by stretching the old cycle (within its
  extension) or cutting it. If the commit was armed after the old cycle's decision point,
  the old cycle is cut at the effective time.
* At the effective time ``hold_o`` takes the value of the new list's first entry.

Rules for the stream gates, meters and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These rules bind those units when they are built.

* A stream gate is evaluated at the frame's first-byte time, and its state and internal
  priority value travel with the frame.
* A frame waits while its meter's update from an earlier frame is in flight.
* A stream changed by a commit keeps separate old and new recovery states until its
  old-version frames have drained. The state is selected by the frame's recorded version,
  and the new one starts from reset. Unchanged streams keep their state.
  The two copies of one frame whose first bytes straddle the flip can therefore both pass,
  once under each state.
