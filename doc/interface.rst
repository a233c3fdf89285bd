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
   * - Stream gates
     - 256, with a shared pool of 1,024 gate control list entries
   * - Meters
     - 512 two-rate three-color meters
   * - Counters
     - 22 words per port (two 64-bit byte counters), 6 per stream, wrapping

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
     - hold request to the MAC merge sublayer, see `Gates and hold at the port`_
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

A port's frames must start no more often than its line rate at PORT_SPEED allows, at least
the wire time ``W`` of the previous frame (see `Guard band`_) after it, and the beats of
one frame can come at any rate. Faster traffic can be dropped as DROP_NO_BUFFER.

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

The gate control list of each port decides when a frame may start on either stream and
drives ``hold_o``, see `Scheduled traffic`_.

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
first sample after reset. On a step the block time advances by the last normal advance in
the cycle of the step, and by the advance of each later normal sample while the exact
value is recomputed over 49 cycles. It then takes the exact value of the current sample. A new step during the recomputation restarts it. The first
exact value after reset is part of the initialization, so ``ptp_time_i`` must be running
for ``ready_o`` to rise. A later step does not lower ``ready_o``.

Configuration port
~~~~~~~~~~~~~~~~~~

The configuration port is an APB4 slave with a 16-bit byte address and 32-bit data.
Every access completes in its access phase (``pready_o`` high when ``psel_i`` and
``penable_i`` are high), except while the internal reset is asserted, see `Reset`_.
Read data and ``pslverr_o`` are valid in the access phase. A read returns the state of its
setup phase. ``pprot_i`` is ignored and
``pstrb_i`` is ignored on reads.

An access ends with ``pslverr_o`` high in these cases, and a write that ends so changes
nothing:

* the address is not in the register map, or ``paddr_i[1:0]`` is not zero;
* a write has ``pstrb_i`` other than ``4'hF``;
* a write goes to a read-only register, including every operational copy and every
  counter;
* a write goes to an admin register, COMMIT_TIME_LO, COMMIT_TIME_HI or COMMIT_CYCLE while
  a commit is armed or syncing;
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
       the 16-bit sequence number, then the next EtherType, all 8 bytes in the frame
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
hit, and one with an empty mask gives an empty forwarding result. A miss, including a
group address (broadcast or multicast) without an entry, floods to the member set of the
classified VID.

The destination set is the forwarding result (or the flood set), together with the
stream's ``split_ports`` when its ``split_en`` is set (see `Splitting`_), AND the member
set of the classified VID, without the ingress port. An empty set drops the frame as
DROP_NO_DEST.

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
     - the stream's ``max_sdu`` is not zero and the frame length is greater, or the
       stream is blocked for oversize
   * - DROP_GATE_CLOSED
     - the stream's gate is closed at the frame's first-byte time
   * - DROP_METER_RED
     - the stream's meter drops the frame
   * - DROP_SEQ_DISCARD
     - discarded by sequence recovery (see `Sequence recovery`_)
   * - DROP_NO_DEST
     - empty destination set

The stream checks (DROP_SDU to DROP_SEQ_DISCARD) apply only to frames that have a
stream. Sequence generation and recovery act after the meter and before the destination
check, so a frame dropped as DROP_NO_DEST still takes a generated number or updates its
recovery state. A frame dropped before recovery does not touch the recovery state or its
counters. A meter result of yellow lets the frame pass with DEI set in the outer tag that
the VLAN tag edit keeps or writes.

A frame that passes goes to the queue manager with its destination set. Copies refused
there are counted per egress port (see `Queuing and admission`_).

Stream filtering and policing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame that has a stream is checked by its stream filter, which is the filter part of
its TBL_STREAM entry. The checks follow the stream filter, stream gate and flow meter of
IEEE 802.1Q-2018, clause 8.6.5.1, and run in the order of the decision drops table:

* ``max_sdu`` not zero and the frame length greater than it gives DROP_SDU.
* ``gate_en`` set and the stream gate ``gate`` closed at the frame's first-byte time gives
  DROP_GATE_CLOSED.
* ``meter_en`` set and the meter ``meter`` dropping the frame gives DROP_METER_RED.

The frame length here is the received length without FCS, as in RX_BYTES.
``oversize_block_en`` blocks the stream after an oversize frame (see `Oversize blocking`_). A frame whose gate is
open and whose gate entry has an internal priority value (IPV) takes the IPV in place of
its classified PCP when its class is looked up in PORT_PRIO_MAP. The PCP in the frame's
tag is not changed by the IPV.

Stream gates
~~~~~~~~~~~~

There are 256 stream gates. Each gate has an entry in TBL_GATE and a gate control list of
``count`` entries taken from a shared pool of 1,024 entries (TBL_GATE_LIST), starting at
pool index ``start``. Pool indices wrap from 1023 to 0. A pool entry holds a gate state
(``open``, ``ipv_valid``, ``ipv``) and an interval in nanoseconds. A gate whose
``count`` or ``cycle_time`` is zero has no running list and shows the state of its
TBL_GATE entry all the time. After reset every gate shows the all-zero state, which is
closed.

A running list repeats in cycles of ``cycle_time`` nanoseconds. Its cycles start at the
boundaries ``E0 + N * cycle_time``, where ``E0`` is the effective time that started the
list and ``N`` is any integer. Within a cycle the entries run in list order, each for its
interval. If the intervals end before the cycle does, the last entry's state holds until
the cycle ends. An entry that reaches the end of the cycle is cut there, and the entries
after it are skipped. The state of a gate at time ``T`` is the state of the entry in force
at ``T``. Entry boundaries are computed from the list and never from the engine's
progress, so a schedule does not drift. Only a commit that writes the gate moves its
boundaries. A CANCEL and a time step never do.

Changes at a commit
^^^^^^^^^^^^^^^^^^^

Gate lists change only at a commit. A gate whose TBL_GATE entry was written in the
committed staging starts its new list (or shows its new fixed state) at the effective time
``E``, so the new list has ``E0 = E``. Every other gate keeps running across the flip with
its current cycle and entry. Pool entries are read from the operational bank when the
engine reaches them, so software must write the TBL_GATE entry of every gate whose pool
entries it changes.

A written gate runs its old list on the old boundaries up to ``E``. The cycle that holds
``E`` is cut at ``E``. The cycle before it, which starts at ``C`` and normally ends at
``C + cycle_time``, is stretched to ``E`` instead when both of these hold:

* ``E`` is after ``C + cycle_time`` and at most ``C + cycle_time + cycle_ext``.
* The effective time became known at or before block time ``C``. It becomes known at the
  block time ``K`` of the first cycle in which COMMIT_STATUS shows the commit armed with
  COMMIT_EFF final, and the comparison is of block times, also after a time step.

In a stretched cycle the state of its last entry (the entry in force just before
``C + cycle_time``) holds from ``C + cycle_time`` to ``E``. A commit armed after the start
of the cycle before ``E`` therefore always cuts. A time step ends a stretch at ``R`` (see
`Resume after a time step`_). A gate with no running list switches from its old fixed
state to the new one at ``E``.

A CANCEL (see `Commit`_) leaves every gate on its old list with its old boundaries, as if
the commit had never been armed. The engine keeps every list on its own boundaries while a
commit is armed and applies a cut or a stretch only to what a lookup returns, so no cycle
is restarted and no entry is moved by the cancel. A frame whose first byte comes after the
CANCEL write gets the state of the old list at its first-byte time. Only a stretch in
progress is visible on both sides: a frame whose first byte is between
``C + cycle_time`` and the CANCEL write can get the stretched state or the old list's state.

Resume after a time step
^^^^^^^^^^^^^^^^^^^^^^^^

A time step (see `Time`_) holds every gate for a fixed time and then resumes every running
list on its own boundaries. Let ``Ts`` be the block time of the first cycle with the
stepped time and ``R = Ts + 16,000`` ns the resume time. The held state ``H`` of a gate is
its state at the block time of the cycle before that cycle, which is the last time before
the step.

* A frame whose first beat is accepted from the first cycle with the stepped time on and
  whose first-byte time is before ``R`` gets ``H``.
* A frame whose first-byte time is at or after ``R`` gets the state of the entry in force at
  that time, on the boundaries ``E0 + N * cycle_time`` of the list that was running at the
  step. After a backward step ``R`` can be before ``E0``, and the boundaries continue below
  ``E0`` with negative ``N``.
* A frame whose first beat was accepted before the step gets either ``H`` or the state of
  its first-byte time as without the step.

Forward and backward steps are treated alike. From ``R`` a gate without a running list
shows its fixed state. A new step before the block time reaches ``R`` starts the resume over,
with ``Ts`` and ``R`` of the new step, and every gate keeps the ``H`` of the first step.

At the step the engine stops its round. It takes the gates sixteen at a time, computes
the non-negative remainder of ``R - E0`` divided by ``cycle_time`` for each running list,
one dividend bit a cycle, and then walks each list from its first entry to the entry in force at ``R``, one pool entry a
cycle. A gate written in a commit that has flipped by the time its group is loaded is
walked on its new list from ``E``. A group of sixteen gates takes 81 cycles, 3 more for each
gate and 1 more for each pool entry read, which is the entry in force and the entries
before it. When the ``count`` values of the running lists add up to 1,024 or less, the
sixteen groups end within 3,090 cycles (9,657 ns) of the step. A flip between the load of
a written gate and its walk makes the engine load the rest of that group again, which
adds at most 83 cycles once. The engine then takes up its round again from gate 0, and
the first visit of each gate, within 1,024 cycles, completes its entry in force. The lists
are therefore in place 4,197 cycles (13,116 ns) after the step, and ``R``, five rounds after
the step, leaves a margin of 2,884 ns. This holds while the block time advances by at most
3.8 ns a cycle on average after the step. Each entry beyond 1,024 adds one cycle. If the
engine is still resuming when the block time reaches ``R``, every gate keeps ``H`` until it
is done, and the entries that have passed since ``R`` are then reported late, one a round,
until the engine has caught up.

A commit pending across a step keeps its effective time, and its written gates run their
old list, resumed as above, up to ``E``. When the step comes during a stretch, ``H`` is the
stretched state, and the stretch ends at ``R``. From ``R`` the cycle in force on the list's
own boundaries and the cycles after it are stretched or cut by the rules above, so a
stretch continues past ``R`` only if ``R`` falls before ``C + cycle_time``. For example, with
``cycle_time`` 100 us, ``cycle_ext`` 50 us, ``E`` at 330 us and ``K`` at 150 us, the cycle
from 200 us is stretched to 330 us. After a step at 305 us with ``R`` at about 322 us, the
gate shows the stretched state up to ``R`` and then the entry in force in the cycle from
300 us, which is cut at ``E``.

A commit can also flip between the last time before the step and ``R``. Its written gates
show ``H`` up to ``R`` like every other gate, and ``H`` is the state of the new list when
``E`` is at or before the last time before the step. A gate that the resume walked before
the flip is taken onto its new list by the engine's next visit, and from ``R`` it can still
show ``H`` in place of its new list for at most 1,024 cycles. Every other written gate runs
its new list exactly from ``R``. A frame whose first-byte time is from ``E`` to ``R`` and whose lookup
starts after ``R`` gets ``H`` or the state of the new list at its first-byte time. A written
gate never shows a state of its old list after the flip other than ``H``, and its new list
runs on the boundaries ``E + N * cycle_time``.

Gate evaluation
~~~~~~~~~~~~~~~

The lookup stage evaluates the gate of a stream with ``gate_en`` once the stream is
known, at the frame's first-byte time (the block time of the cycle its first beat was
accepted). The gate engine serves the 256 gates round robin, one every four cycles
(3,200 ns a round), and keeps for each gate its last transition, the state before it and
its next transition. The state returned is exact when both of these hold:

* Every interval of the running lists is at least 12,000 ns. This includes the last
  entry of a cycle up to the cycle's end, a cycle shortened by a cut, and the time from
  ``E`` to the first boundary of the new list.
* The lookup of the frame starts within 8,192 ns of its first byte. This always holds
  on ports at 1 Gb/s and 10 Gb/s. At 100 Mb/s the parser needs up to 96 bytes
  (7,680 ns) for the keys, which leaves 512 ns for the wait in the lookup stage.

These rules hold across a CANCEL and, after a time step, from ``R`` on within the limits
given in `Resume after a time step`_. The time from ``R`` to the first transition after it
is not an interval in this sense. The resume places the entry in force at ``R`` and the
transition that ends it before ``R``, so that transition is reported on time however soon
it follows ``R``. A stretch is applied to the lookup result, so it is
exact for every frame looked up while the commit is armed.

Below these limits the schedule itself is still followed, but a transition that comes
less than 12,000 ns after the previous one can be reported late, and a frame looked up
more than 8,192 ns after its first byte can be given the state of an earlier entry of its
gate. No other state is ever reported. When the previous transition itself came at least
12,000 ns after its own predecessor, the late report lasts at most 12,000 ns minus the
distance between the two transitions, and a frame whose first byte falls in that time gets
the state of the short entry before the late transition.

Meters
~~~~~~

There are 512 two-rate three-color meters after the bandwidth profile algorithm of
MEF 10.3 for a single flow, as the flow meter of IEEE 802.1Q-2018 clause 8.6.5.1.3
prescribes. Each meter has a committed bucket (rate ``cir``, size ``cbs``) and an excess
bucket (rate ``eir``, size ``ebs``), both counted in tokens of 2\ :sup:`-20` byte. Rates
are in units of 2\ :sup:`-20` byte per nanosecond (7,629.39 bit/s), and sizes in
bytes. A frame of ``L`` bytes needs ``L * 2^20`` tokens.

A frame reaches its meter when the decision pipeline meters it. Its arrival time ``t`` is
the block time of that cycle, which is a few cycles after its last beat and later when the
decision pipeline is backed up. Frames are metered one at a time in decision order, at
most one a cycle, and each frame sees the buckets left by the frame before it on the same
meter. Two frames of one meter in consecutive cycles give exactly the result of metering
them one after the other, and the decision pipeline never waits for a meter. The
parameters come from the bank of the frame's version.

With ``C`` and ``E`` the bucket contents left by the previous frame at time ``t0``,
``dt = t - t0`` and ``CBS = cbs * 2^20``, ``EBS = ebs * 2^20``, a frame is metered as
follows. All values are exact integers.

1. Refill. ``dt`` is taken modulo 2\ :sup:`64`, so a frame after a backward time step
   sees a very large ``dt``. If ``dt`` is 2\ :sup:`32` ns or more, both buckets are full:
   ``C' = CBS``, ``E' = EBS``. Otherwise ``S = C + cir * dt``, ``C' = min(S, CBS)``,
   ``O = max(S - CBS, 0)`` and ``E' = min(E + eir * dt + (coupling ? O : 0), EBS)``.
2. Color. The frame's input color is yellow if ``color_aware`` is set and the frame's
   DEI is 1, and green otherwise. DEI is that of the outer tag as received, 0 for an
   untagged frame. A green frame with ``L * 2^20 <= C'`` is green and takes its tokens
   from ``C'``. Else a frame with ``L * 2^20 <= E'`` is yellow and takes its tokens from
   ``E'``. Else it is red and takes no tokens.
3. Mark all red. If ``mark_red_en`` is set and the meter's mark-all-red flag is set, the
   frame is red and takes no tokens, whatever step 2 found. A red frame with
   ``mark_red_en`` set sets the flag.
4. Outcome. A red frame, and a yellow frame when ``drop_yellow`` is set, is dropped and
   counted as DROP_METER_RED. A yellow frame that is not dropped leaves with DEI 1 in
   the outer tag that the VLAN tag edit keeps or writes. A green frame is not changed.

The buckets keep their fractions, so no token is lost to rounding. A meter starts with
full buckets and a clear flag after reset, and after every commit in whose staging its
TBL_METER entry was written: the first frame metered after the flip finds ``C' = CBS`` and
``E' = EBS`` of its own version's parameters, and its ``dt`` does not matter. The flag is
cleared in no other way. Meters not written in the staging keep their buckets and flag
across the commit. A frame of a stream whose ``meter_en`` is clear does not touch any
meter.

Oversize blocking
~~~~~~~~~~~~~~~~~

Each stream has a blocked flag, clear after reset. A frame of a stream whose
``oversize_block_en`` is set (in the frame's version) and whose length exceeds a non-zero
``max_sdu`` sets the flag. While the flag is set, every frame of the stream is dropped as
DROP_SDU, whatever its length and version. The flag is cleared only at a commit flip that
changes the stream (see `Recovery and commits`_). A frame sets the flag only if its
version is still the operational one when it is decided, so an oversize frame of the old
version decided after a flip is dropped but never sets the flag. A frame decided in the
flip cycle itself is ordered before the flip.

Sequence generation
~~~~~~~~~~~~~~~~~~~

Each stream handle has a 16-bit generation counter, which is 0 after reset and is kept
across commits. A frame of a stream with ``seq_gen_en`` set that is not dropped by the
VLAN filter, the stream filter, the gate or the meter takes the counter's value as its
sequence number, and the counter then increments modulo 65,536. Frames take numbers in the
order in which they leave the decision pipeline. The generated number replaces a received
one. Such a frame does not go through sequence recovery, even if ``seq_rcvy_en`` is also
set. The next number is readable as ``gen_seq`` of TBL_RCVY_CNT.

Splitting
~~~~~~~~~

When a frame's stream has ``split_en`` set, ``split_ports`` is added to its forwarding
result before the VLAN member set and the ingress port are removed (see `Forwarding`_).
Every copy of the frame carries the same sequence number, and each copy is edited for its
own egress port (``rtag_ports`` and the VLAN untagged set).

Sequence recovery
~~~~~~~~~~~~~~~~~

A frame of a stream with ``seq_rcvy_en`` set and ``seq_gen_en`` clear goes through the
sequence recovery function of its stream (IEEE 802.1CB, clause 7.4.3). The parameters come
from the stream's TBL_RCVY entry in the frame's version. Frames of one stream are
recovered one after the other in the order in which they leave the decision pipeline,
whatever their ingress ports. A discarded frame is dropped as DROP_SEQ_DISCARD. The
recovery counters are described with TBL_RCVY_CNT (see `Recovery counter table`_).

A recovery state holds TakeAny, the last accepted number RecovSeqNum, a history of 32
bits (bit ``i`` set when RecovSeqNum minus ``i`` has been accepted), the reset timer, the
two latent error timers and the latent error difference. A reset state has TakeAny set
and every other field zero. Let ``H`` be ``hist_len``, where 0 acts as 1 and values above
32 act as 32, and let ``P`` be ``latent_paths``, where 0 acts as 1.

A frame without an R-TAG counts ``tagless``. It passes if ``take_no_seq`` is set and is
discarded otherwise, and it changes nothing else in the state.

For a frame with an R-TAG and sequence number ``n``, the difference ``d`` is
``(n - RecovSeqNum) mod 65,536`` read as a signed 16-bit number (-32,768 to 32,767).

.. list-table:: Vector algorithm (``match_alg`` = 0)
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Outcome
   * - TakeAny set
     - passes. TakeAny is cleared, RecovSeqNum becomes ``n`` and the history becomes 1.
   * - ``d >= H`` or ``d <= -H``
     - discarded and counted in ``rogue``
   * - ``-H < d <= 0``, history bit ``-d`` set
     - discarded (a duplicate)
   * - ``-H < d < 0``, history bit ``-d`` clear
     - passes and counts ``out_of_order``. History bit ``-d`` is set.
   * - ``0 < d < H``
     - passes, and counts ``out_of_order`` if ``d != 1``. History bits ``H - d`` to ``H - 1`` that are clear are counted in ``lost``.
       The history is shifted left by ``d``, bit 0 is set and bits ``H`` and above are
       cleared. RecovSeqNum becomes ``n``.

.. list-table:: Match algorithm (``match_alg`` = 1)
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Outcome
   * - TakeAny set
     - passes. TakeAny is cleared and RecovSeqNum becomes ``n``.
   * - ``d = 0``
     - discarded
   * - ``d != 0``
     - passes, and counts ``out_of_order`` if ``d != 1``. RecovSeqNum becomes ``n``.

For frames with an R-TAG, in both algorithms, every passed frame counts ``passed``, loads the
reset timer with ``reset_ticks`` and adds ``P - 1`` to the latent error difference. Every
discarded frame counts ``discarded`` and subtracts 1 from the difference. The difference is a
signed 16-bit number that saturates at -32,768 and +32,767. Tagless frames count ``passed``
or ``discarded`` but leave the difference alone.

With the vector algorithm, a copy that arrives after more than ``65,536 - H`` newer frames
of its stream reads as a new frame and passes a second time. The largest difference of
path delays must therefore stay below that many frames.

The match algorithm remembers only the last accepted number, so a copy that arrives after
a newer frame passes again. It suits streams whose copies never cross a newer frame.

Recovery timers
~~~~~~~~~~~~~~~

The reset timeout and the latent error test are driven by a timer sweep. A tick occurs in
every cycle in which bit 16 of the block time differs from its value in the previous
cycle, so the tick period ``T`` is 65,536 ns. At each tick the sweep starts a round that
visits streams 0 to 1023 in increasing order, one visit per stream. A round ends within
5,120 clock cycles of its tick (16 us at 320 MHz). A tick that comes while a round is running starts another round as soon
as it ends, and further ticks in that time are lost. A time step can therefore add or
remove one round.

A visit acts on the stream's state of the operational version, using the TBL_RCVY entry
in the operational view. Visits and frames of one stream are applied in pipeline order,
and which of two nearly simultaneous ones comes first is not specified. A visit does the
following, in order:

1. Reset timeout. If ``reset_ticks`` is not zero and TakeAny is clear, the state is reset
   when the reset timer is 1 or less, and ``resets`` counts. Otherwise the timer is
   decremented. A state whose last frame passed at time ``t`` is therefore reset at
   the ``reset_ticks``-th visit after ``t``, which is after
   ``t + (reset_ticks - 1) * T - 16 us`` and no later than ``t + reset_ticks * T + 16 us``,
   unless a frame passes before. ``reset_ticks`` of 0 disables the timeout. The reset
   keeps the latent error difference and timers.
2. Latent error test, if ``latent_en`` is set. When the test timer is 1 or less, the
   test runs and the timer is loaded with ``latent_period``. Otherwise it is decremented.
   The test reports a latent error when the magnitude of the difference exceeds
   ``latent_diff``. A latent error sets IRQ_STATUS bit 2.
3. Latent error reset, if ``latent_en`` is set. When the latent reset timer is 1 or
   less, the difference is set to 0, ``latent_resets`` counts and the timer is loaded with
   ``latent_reset_period``. Otherwise it is decremented.

A reset state has both latent timers at zero, so its first visit both tests and resets
the difference. Tests then run every ``latent_period`` ticks and resets every
``latent_reset_period`` ticks (0 acts as 1 for both).

Recovery and commits
~~~~~~~~~~~~~~~~~~~~

A stream is changed by a commit when its TBL_STREAM or TBL_RCVY entry was written by a
WRITE that ended with TST_OK since the previous flip (or since reset), whatever the value
written. Every stream has two recovery states. For an unchanged stream, frames of both
versions use the same state, which the flip keeps. For a changed stream, frames of the
old version keep using the old state until they have drained, and frames of the new
version use a new state that starts from reset. The state is selected by the version the
frame recorded at its first byte. From the flip on, the sweep visits only the new state.
The two copies of one frame whose first bytes straddle the flip can therefore both pass,
once under each state. The flip also clears the oversize blocked flag of every changed
stream. Generation counters and recovery counters are not changed by a commit.

A reset of the block resets every recovery state, clears every recovery and generation
counter and clears every blocked flag.

Learning and aging
~~~~~~~~~~~~~~~~~~

A frame that passes the decision teaches the forwarding database when its ingress port has
learning enabled (PORT_VLAN bit 17) and its source address is unicast. The entry key is
the source address and classified VID, and its port is the ingress port. A learned entry
is valid in both views. No learning takes place when the (SA, VID) key has a static entry
in either view. An existing learned entry for another port is moved to the ingress port.
If all four candidate slots hold other entries and relocation (see `Forwarding
database`_) finds no room, the learn fails and LEARN_FAIL is counted on the ingress port.
Learn requests wait in a queue of 8, and a request that finds the queue full fails in the
same way. A frame whose source address is already learned on its ingress port only renews
the entry's age. Such a refresh is dropped when it finds the queue full and is never
counted in LEARN_FAIL, which counts only new or moved addresses that could not be learned.

Every learn and refresh is applied by key. The engine reads the key's four candidate slots
when it takes the request from the queue and writes its result before it takes another
request, so one (SA, VID) pair never has two entries and a refresh renews the key's own
entry wherever relocation has moved it.

Aging is enabled by AGE_CTRL bit 0. Clearing AGE_CTRL starts no further sweep, and a
sweep in progress completes. The age is a 2-bit field kept with the entry in its
slot. A learned entry gets age 3 when it is learned, and again whenever a passing frame
from a port with learning enabled carries its source address and its refresh is applied.
Every AGE_PERIOD microseconds of block time, counted from when aging is enabled, an aging
sweep visits every entry. A learned entry with age 0 is removed, and any other learned
entry has its age decremented, so an entry that is not refreshed is removed at the fourth
visit after its last refresh. Static entries do not age. A time step of more than 1 us in
either direction restarts the current microsecond. Periods that end while the sweep of an
earlier period has not yet started are served by that one sweep.

The engine serves one request at a time: a learn or refresh with all of its relocation, a
table command, or one row of a sweep (aging, FLUSH, or the sync after a commit). A sweep
row reads the four slots of one row and writes them back if any changed. The engine uses
the RAMs only in cycles without a frame lookup, and every RAM access is served within 10
cycles. A table command starts after at most the request in progress and one more, ahead
of the rest of the learn queue and of any sweep row, so it waits at most 2,156 cycles. One
sweep runs at a time. A FLUSH that arrives while another sweep runs starts when it ends,
ahead of a waiting sync, which starts ahead of a due aging sweep.

A sweep that runs or waits to start takes the engine as soon as the learns since its last
row have used 9 cycles (three learns without relocation), or when the learn queue is
empty. While a sweep runs or waits, the relocation chain of a learn stops growing at 8
entries.

.. list-table:: Engine times in cycles
   :header-rows: 1
   :widths: 40 30 30

   * - Request
     - Idle lookup stage
     - Bound
   * - Learn or refresh without relocation
     - 4
     - 22
   * - Learn relocating ``n`` entries
     - ``4 + 6n``
     - ``22 + 33n``
   * - One sweep row
     - 1 unchanged or 3 written while nothing else waits, 4 otherwise
     - 22
   * - Sweep, from falling due to its end
     - 2,048 to 6,146 without learning
     - 656,734

The bound of a sweep is the learn in progress when it falls due, with a chain of 32 (1,078
cycles), up to 296 cycles to start, and 320 cycles for each of its 2,048 rows: the row,
9 cycles of learning, one learn relocating 8 entries, and 5 idle cycles. It is 2.05 ms
at 320 MHz. Table commands that run meanwhile, and for a FLUSH or a sync another sweep
that runs when it is requested, add their own time. An aging sweep writes every row that
holds a learned entry, so in a full table it takes close to 6,146 cycles on an idle lookup
stage. A FLUSH and a sync write only the rows they change.

A learn request is applied within the time of the requests ahead of it in the queue and
its own, plus one sweep row after each of them while a sweep waits, plus any table command
that runs meanwhile. With seven requests ahead this is at most 8,800 cycles, the learn
latency bound. With none ahead and no sweep waiting, a learn that relocates ``n`` entries
is applied within ``22 + 33n`` cycles, which is 1,078 cycles at ``n = 32``. The longest
learn measured by the lookup unit testbench (``tb_lkp``), with lookups at full rate and
one learn at a time up to the first failure, took 297 to 382 cycles on its seeds 1 to 3.

An entry that is not refreshed is removed no earlier than three periods less one sweep
bound after its last applied refresh, because a sweep can reach the entry's row late in
one period and early in a later one, or relocation can move the entry between the two. It
is removed no later than four periods plus two sweep bounds plus the learn latency bound
after it, provided that AGE_PERIOD is longer than two sweep bounds (4.1 ms). A refresh
that was dropped does not count, so under a flood of new addresses that keeps the queue
full an entry can age out although its station still sends.

Class and strict priority
~~~~~~~~~~~~~~~~~~~~~~~~~

The class of a copy on egress port ``p`` is ``prio_map[pcp]`` of port ``p``
(PORT_PRIO_MAP), where ``pcp`` is the classified PCP. Each port has eight queues, one
per class. Classes with their bit set in PORT_PREEMPT are preemptable and are sent on
``tx_p``, the others on ``tx_e``. The stream of a copy is taken from the operational
PORT_PREEMPT when the copy is dequeued. On each of the two streams the port sends the
head frame of the highest eligible class, class 7 first. A class is eligible when its
queue is not empty, its gate and guard band allow the head frame (see `Scheduled
traffic`_) and, for a class with a credit-based shaper, its credit is zero or more (see
`Credit-based shapers`_). When a class changes stream,
its next frame waits until its frame in progress on the old stream has ended, so a flow
is never reordered.

Queuing and admission
~~~~~~~~~~~~~~~~~~~~~

A passed frame is offered to each port of its destination set. The copy for port ``p``
and class ``c`` is first checked against the class's maximum SDU, PORT_MAX_SDU\ *c* of
port ``p`` (IEEE 802.1Q-2022, 8.6.8.4, queueMaxSDU). When that value is not zero and the
copy's wire length ``copy_len`` (see `Egress editing`_) exceeds it, the copy is discarded
and counted as DROP_OVERRUN on port ``p``. It is not queued and does not count against
any limit. A copy that passes this check is admitted if both hold:

* cells in queue (``p``, ``c``) plus the frame's cells is at most PORT_QUEUE_LIMIT of
  ``p``, which applies to each of the port's eight queues;
* cells in all queues of ``p`` plus the frame's cells is at most PORT_LIMIT of ``p``.

A frame occupies ``ceil(length / 64)`` cells of its received length. The cells of a copy
count against its queue and port from its admission until the scheduler dequeues it, not
until it is sent. Frames are admitted one at a time in the order they leave the decision
pipeline. A refused copy is counted as DROP_QUEUE_FULL on its egress port, and the other
copies are not affected. At admission every copy has exactly one outcome: DROP_OVERRUN,
DROP_QUEUE_FULL or TX_ENQUEUED. The maximum SDU and the limits are read from the
operational bank in the cycle of the admission.

An admitted copy is later either completed on ``tx_e`` or ``tx_p`` or discarded, and a
discarded copy is counted as DROP_OVERRUN on its port and in DROP_CLASS\ *c* of its class
(see `Per-class counters`_). It is discarded in two cases:

* at the head of its queue, when its ``copy_len`` exceeds a non-zero PORT_MAX_SDU\ *c* in
  force when it becomes the head, or after any later flip while it is still the head;
* at the head of its queue or in its egress context, when it never fits a window of its
  class in the list in force (see `Longest window`_).

The maximum SDU is not checked again once a copy has left its queue for an egress context,
which can happen up to the egress lead (256 ns) before its gate opens (see `Gates and hold
at the port`_). A copy taken before a flip that lowers PORT_MAX_SDU\ *c* is therefore sent.
A copy discarded at the head is dequeued without being sent. Its cells leave the counts of
its queue and port as for a sent copy, no egress context takes it, and no shaper is
charged for it. The copy behind it becomes the head and is checked and scheduled as usual,
so the discard does not hold up its class, and the other classes are not affected. A head
that fails the maximum SDU check is discarded within 1 us of becoming the head or of the
flip. A frame's cells return to the free list when its last admitted copy has been sent or
discarded, or at once if no copy was admitted.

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

The frame's sequence number is the generated number when its stream has ``seq_gen_en``
set (see `Sequence generation`_). Otherwise it is the number it was received with, or 0
when it arrived without an R-TAG.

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
       that would run past its gate's close

Scheduled traffic
-----------------

Each port runs a gate control list (802.1Qbv) that opens and closes the transmission gates
of its eight classes and drives ``hold_o``. A list has up to 256 entries in TBL_GCL and is
described by the port's PORT_GCL_LEN, PORT_CYCLE_TIME and PORT_CYCLE_EXT registers. The
lists are staged and committed like every other table (see `Commit`_), and a list starts
its first cycle at the effective time of the commit that wrote it.

Timeline
~~~~~~~~

An entry holds the gate states (bit ``c`` set opens class ``c``), an operation and an
interval in nanoseconds (see `Gate control list table`_). A running list with length ``N``
of 1 or more and cycle time ``C`` of 1 or more repeats cycles. The first cycle starts at
the list's start time ``P`` and cycle ``n`` normally starts at ``P + n * C`` and lasts
``C``. In such a nominal cycle, which starts at ``S``, the entries are laid out in index
order, each starting where the previous one ended. They form the list's segments:

* entry ``i`` below ``N - 1`` covers ``[S + o(i), S + min(o(i) + interval(i), C))``, where
  ``o(i)`` is the sum of the intervals of entries 0 to ``i - 1``;
* entry ``N - 1`` covers ``[S + o(N - 1), S + C)``, so it is cut at the cycle end or
  stretched to it.

An entry below ``N - 1`` whose interval is 0, and any entry that starts at or after
``S + C``, forms no segment. The last segment of a nominal cycle therefore ends at
``S + C``. A cycle that a commit ends at its effective time ``T`` (see
`Commit of a list`_) differs from the nominal cycle only at its end. A cut cycle, which
ends before ``S + C``, has the segments that start before ``T``, the last of them cut at
``T``. In a stretched cycle, which ends after ``S + C``, the last segment of the nominal
cycle lasts until ``T`` and no later entry is laid out. This is the cycle-time extension of
IEEE 802.1Q-2022, 8.6.9, which extends the last entry of a cycle. An entry that starts at
or after ``S + C`` thus never forms a segment, in any cycle. For example, with ``C`` of
10,000 ns and four entries of 4,000 ns, entry 2 covers ``[S + 8,000, S + 10,000)`` and
entry 3 forms no segment. If the cycle is stretched to ``T = S + 13,000``, entry 2 lasts
until ``T``.

The state of the list at time ``t`` is that of the segment that covers ``t``. It consists
of the eight gate states and a hold state. The hold state of a segment is 1 after
set-and-hold-MAC, 0 after set-and-release-MAC, and that of the previous segment after
set-gate-states. The first segment of a list that starts at a commit or a restart takes
hold state 0 for set-gate-states. An entry that forms no segment changes no state, the
hold state included.

A port whose running list has length 0 or cycle time 0 has every gate open and hold state
0 at all times. This is the state after reset, because every list register resets to 0.

Two rules apply to the segments of a nominal cycle of a list. A cut or stretched cycle
lays out no entry that the nominal cycle does not, so the rules need only the nominal
cycle:

* Every segment must last at least 128 ns. This includes a segment cut at the cycle end,
  so a list whose cycle time is below 128 ns always breaks the rule.
* The engine reads the entries in order up to the first one whose segment reaches the
  cycle end. Of these, at most 12 in a row may form no segment, counted across the cycle
  wrap.

A list that breaks either rule is refused at the commit (see `Commit`_). Some segments are
made shorter by the timeline itself and are exempt: the segment cut at a commit's effective
time, the held segments of a CANCEL at or after ``S + C`` in a stretched cycle and of a
flip that finds its list not joined (see `Commit of a list`_), and the held segment of a
time step and the part of a resumed list from ``R`` to its next boundary (see
`Time steps`_). The part from ``R`` is shown on time
when the resume is exact, and a held segment that ends at ``T`` ends on time when ``T`` is
at least 16 clock cycles after the step.

Gates and hold at the port
~~~~~~~~~~~~~~~~~~~~~~~~~~

The gate and guard band check is applied when the first beat of a frame becomes valid on
``tx_e`` or ``tx_p``. Let ``t = now(m - 2)`` for a first beat that becomes valid in cycle
``m``. The first beat of a frame of class ``c`` can become valid in cycle ``m`` only if

* gate ``c`` is open at ``t``,
* ``W + 16 <= E(c) - now(m - 3)``, where ``W`` is the frame's wire time (see `Guard band`_)
  and ``E(c)`` is the close time of class ``c`` as seen from ``t``, and
* ``W + 16 <= L(c)`` when the longest window ``L(c)`` of the list in force applies (see
  `Longest window`_).

A frame that is ready in its egress context, on a stream whose previous frame has ended,
starts in the first cycle ``m`` that passes this check. The 16 ns cover the cycles from the
check to the valid beat, so a frame whose first beat is taken when it becomes valid ends
before its gate closes. A scheduled frame that was chosen early enough starts 2 cycles
after the first cycle whose block time is at or after its gate's opening time.

Frames are chosen for the egress contexts ahead of their gates, so the first cells of a
chosen frame are read while its gate is still closed, and the first beat is held in the
context until the check above passes. The scheduler checks gate ``c`` at the look-ahead time
``now + 256`` ns (the egress lead), the guard band as ``W + 16 <= E(c) - B`` and the
longest window as the start check does. ``E(c)`` is seen from the look-ahead time, and
``B`` is the latest of ``now + 252`` ns, 1 ns before the opening of gate ``c`` when it
opens after that, and the time at which the frames already held on the class's stream end
at line rate. A context takes no new frame while the frame it holds waits for its gate. A
frame that no longer fits when its stream becomes free, because the MAC took the previous
frame slower than the line rate, waits in its context for the next window of its class in
which it fits.

A frame held in an egress context that never fits a window of its class in the list in
force (see `Longest window`_), for example one chosen before a commit that shortened the
windows of its class, is discarded from the context. Its first beat never becomes valid, so
no beat of it leaves on ``tx_e`` or ``tx_p``. Its cells are freed without being read,
apart from the cells the context has already staged, and it completes as a sent frame does, except that it is counted as DROP_OVERRUN and in
DROP_CLASS\ *c* instead of TX_EXPRESS or TX_PREEMPT, TX_BYTES and TX_CLASS\ *c*. The
context and its stream are then free for the next frame. A frame whose first beat has
become valid is always sent.

``hold_o`` follows the hold state, advanced by the port's PORT_HOLD_ADV (``A_h``) and
PORT_REL_ADV (``A_r``) in nanoseconds. With ``t = now(m - 2)`` and ``H(x)`` the hold state
at time ``x``, ``hold_o`` in cycle ``m`` is

* ``H(t + A_h) OR H(t + A_r)`` when ``A_h >= A_r``,
* ``H(t + A_h) AND H(t + A_r)`` when ``A_h < A_r``.

``hold_o`` therefore rises ``A_h`` before a set-and-hold segment and falls ``A_r`` before
the set-and-release segment that ends it, as long as the hold lasts longer than
``|A_h - A_r|``. ``hold_o`` in cycle ``m`` uses the advances in force in cycle ``m - 2``.
The rule holds exactly for every advance of 0 to 640 ns, whatever the
number of segments between ``t`` and the advanced time. A commit with a larger admin
PORT_HOLD_ADV or PORT_REL_ADV on any port is refused (see `Commit`_). The hold request
does not stop ``tx_p`` in the block, and the MAC merge sublayer acts on it.

Guard band
~~~~~~~~~~

The wire time ``W`` of a frame of ``B`` bytes (``copy_len``, without FCS) counts the
minimum frame size, FCS, preamble and start delimiter and the inter-frame gap::

    bytes = max(B, 60) + 24
    W     = ceil(bytes * 8 / rate)   ns, rate in Gb/s from PORT_SPEED

so ``W`` is ``ceil(0.8 * bytes)`` at 10G, ``ceil(3.2 * bytes)`` at 2.5G, ``8 * bytes`` at
1G and ``80 * bytes`` at 100M.

The close time ``E(c)`` seen from time ``t`` is the end of the unbroken run of time from
``t`` on in which gate ``c`` is open, on the timeline as it runs. The run can span any
number of segments. It continues across the cycle wrap and, while a commit that writes the
port's list is pending, through the effective time into the new list (see
`Commit of a list`_), with the cycle cut or stretched and the cycle-time extension applied
as they run. If gate ``c`` is closed in the segment that covers ``t``, the class does not
pass. A segment boundary where a class stays open is never a close, so a frame can run
across it. A class that is open in every segment of a running list has no close while no
commit that writes the port's list is pending, and it passes the check with any frame.
For the guard band a commit is pending on a port from the cycle in which the port's
effective time is known (see `Commit of a list`_), which on a port whose list is checked
is after its check, until the flip.

A start is judged against the timeline as it is known at the check. A close added later,
when a commit's effective time becomes known or by a CANCEL, a refusal or a time step, can
therefore fall inside a frame that has already started. The frame runs past it by at most
its wire time.

``E(c) - t`` saturates at 262,143 ns. This is more than ``W + 16`` of the longest copy (a
frame of 2,048 bytes with a tag and an R-TAG inserted) at every PORT_SPEED, so the
saturation never changes a decision.

A close is never reported later than the timeline gives. It can be reported earlier in
these intervals:

* While the window is rebuilt after a time step (see `Time steps`_), and while the engine
  joins a new list (see `Commit of a list`_).
* For at most 48 cycles after a CANCEL that comes before the block time reaches ``T``, or
  ``S + C`` in a stretched cycle (see `Commit of a list`_).
* For at most 16 cycles after the engine builds a segment or takes an event (a commit's
  effective time becoming known, a join, a cancel or a step), while it computes the open
  runs that follow. A start checked in a segment that the engine built at least 64 cycles
  earlier and at least 16 cycles after the last of these events is never delayed by this.

Longest window
^^^^^^^^^^^^^^

The longest window ``L(c)`` of class ``c`` is the longest unbroken run of time in which
gate ``c`` is open in one cycle of the list in force. The run can span any number of
segments, and a run that reaches the cycle end continues into the run at the start of the
cycle, so that the two count as one. ``L(c)`` is 0 when no segment opens gate ``c``.
``L(c)`` saturates at the same value as ``E(c) - t`` (see `Guard band`_), so the
saturation never holds back or discards a frame.

``L(c)`` applies to the start check and the look-ahead (see `Gates and hold at the port`_)
when the list in force has a finished walk (see below), ``L(c)`` is not 0 and gate ``c``
is not open in every segment of the list. The close check compares with ``now(m - 3)``,
the block time of the cycle before that of ``t``, so without the longest window check a
frame that misses ``L(c)`` by less than ``now(m - 2) - now(m - 3)`` could pass a check
made exactly at an opening. A frame of class ``c`` never fits when ``L(c)`` applies and
``W + 16 > L(c)``, with ``W`` its wire time at the operational PORT_SPEED. Such a frame
never starts, and it is discarded as given below, so a frame is discarded by this rule
exactly when it can never start.

A class that no segment opens keeps its frames, because none of them could be sent in
place of the others, and they wait for a later list. No frame of a class that is open in
every segment is discarded by this rule, and neither is any frame on a port whose list has
length 0 or cycle time 0, which opens every gate all the time. This is the state after
reset.

``L(c)`` is computed once for each list that a commit brings into force, by a walk of the
segments that the list engine builds for one whole cycle of the list. This is the first
cycle whose first segment the engine builds after it joins the new list, ahead of the
effective time. The walk ends when the engine builds the last segment of that cycle, which
is before the block time reaches the start of that segment. The result comes into force at
the flip, or at the end of the walk when that is later. Until the flip the values of the
old list are used, and from the flip to a later end of the walk ``L(c)`` does not apply.
A CANCEL drops the walk and leaves the old values in force. A time step changes no value,
because it resumes the same list in its own phase. A walk in progress at a step measures
instead the first cycle whose first segment the engine builds after the resume, so the
part of a cycle built by a resume is never measured. A list that is not joined at its flip
is walked on the first cycle whose first segment the engine builds after the flip, which
comes after the resume that follows the flip (see `Commit of a list`_).

A frame that never fits, at the head of its queue or in an egress context, is discarded
within 2 us of the latest of these times: the end of the walk, the effective time, the
frame becoming the head of its queue and, for a frame in an egress context, the end of the
frame ahead of it on its stream. Discards at the head and from a context are
described in `Queuing and admission`_ and `Gates and hold at the port`_.

Commit of a list
~~~~~~~~~~~~~~~~

A port's list is written in a staging when TBL_GCL WRITE reaches any entry of the port, or
when the admin PORT_GCL_LEN, PORT_CYCLE_TIME or PORT_CYCLE_EXT of the port is written. The
written flags are cleared when the sync of the next commit starts. A commit restarts only
the written lists. An unwritten list keeps running across the flip with its own entries,
cycle start and remaining time, as if no commit had taken place. The written lists are
checked when the commit is armed, and a list that breaks a rule of `Timeline`_ refuses
the commit (see `Commit`_).

For a written list, let ``T`` be the effective time. The new list (the admin entries and
registers) starts its first cycle at ``T``, so ``P = T``. The old list runs up to ``T``,
and its cycle in which ``T`` falls is ended there:

* The old list decides at the start ``S`` of each of its cycles. If ``T`` is at or before
  ``S + C + X`` (``X`` is the old list's PORT_CYCLE_EXT), that cycle ends at ``T``. It is
  stretched when ``T`` is after ``S + C`` and cut when ``T`` is before it, and its
  segments are those of `Timeline`_.
* A cycle whose decision was taken before the effective time was known is cut at ``T`` if
  ``T`` falls inside it, and otherwise ends normally.

The decision for a cycle is taken when the cycle's first segment enters the engine's
window, which holds the segment in force and up to seven following segments. That is within
40 cycles after the end of the segment eight places before the cycle start, because the
engine also reads the entries that form no segment. The effective time is known 4 cycles
after COMMIT_STATUS shows the commit armed with COMMIT_EFF final (see `Commit`_), or, on a
port whose list is checked, when its check ends if that is later. A commit whose effective
time is known at least one old cycle plus eight segments before it is therefore always
stretched or cut by the first rule.

The segments of the new list follow ``T`` on the timeline, so the guard band treats ``T`` as
a close for every class that the new list's first segment does not open, and a class open
on both sides of ``T`` is not closed there. While the engine joins the new list, which takes
up to 40 cycles after the effective time becomes known, ``T`` can count as a close for every
class. On a port whose list is checked the join therefore ends at most 840 cycles after
the ARM decision, unless a time step falls in that time. At ``T`` the hold state is that of
the new list's first segment, and the advanced edges of ``hold_o`` are taken on the joined
timeline. An edge whose advanced time falls before the join can come late, but no later
than the join. A new list with length 0 or cycle time 0 opens every gate with hold state 0
from ``T``.

The check and the join end before ``T`` while the block time advances by at most 4.7 ns a
cycle on average from the ``now`` of the ARM decision (see `Commit`_). When the block time
reaches ``T`` first, for example after a forward step, the flip waits for the check, and
until the flip a written list that has not joined shows its old list. A flip that finds
the written list not joined, because the check ended late or the join had not ended,
holds the state that the port shows in the flip cycle until ``Tf + 4,096`` ns, where
``Tf`` is the block time of the flip. The new list then resumes with ``P = T``, in its
phase, as after a time step (see `Time steps`_) with ``Tf`` in place of ``Ts``.

A CANCEL of an armed commit (see `Commit`_) leaves every written list on its old list, in
its old phase: its boundaries stay at ``P + n * C`` and no gate closes for the cancel. What
the port shows depends on how far the engine has built towards the new list in the cycle
of the COMMIT_CTRL write that cancels:

* Until the engine has built a segment of the old list that differs from the old list
  without the commit, the gates and ``hold_o`` do not change for the CANCEL. Such a
  segment is the one cut at ``T`` in a cut cycle, or, in a stretched cycle, the stretched
  segment itself, which lasts past ``S + C``. A cycle whose end at ``T`` is decided but
  not yet built runs to ``S + C``.
* After that, and while the block time is before the point where the two differ (``T`` in
  a cut cycle, ``S + C`` in a stretched one), the engine returns to the old list as it had
  built it before the change, whether or not it has joined the new list. The gates and the
  hold state are those of the old list without the commit in every cycle, and ``hold_o``
  follows them by the rule of `Gates and hold at the port`_. The window is rebuilt in the
  32 cycles after the CANCEL, so in that time the following can differ. For up to 8 cycles
  after the CANCEL the gates and ``hold_o`` can keep the values they have in the cycle of
  the CANCEL, so a boundary of the old list in those 8 cycles can be shown up to 8 cycles
  late. An edge of ``hold_o`` that is brought forward by more than 128 ns can come late,
  but no later than 32 cycles after the CANCEL. A close can be reported early for a while
  longer (see `Guard band`_).
* In a stretched cycle at or after ``S + C``, where the old list would already be in its
  next cycle, the stretch has already been shown and is not undone. The port keeps the
  gates and ``hold_o`` of the cycle of the CANCEL until ``Tc + 1,536`` ns, where ``Tc`` is
  the block time of that cycle, and then resumes the old list in its phase as after a time
  step (see `Time steps`_), with ``Tc`` in place of ``Ts`` and ``Tc + 1,536`` in place of
  ``R``. The resume is exact while the block time advances by at most 4.5 ns a cycle on
  average after the CANCEL.

A commit refused by the list check never flips, also when the block time has reached ``T``
while the flip waited for the check. It acts on the lists as a CANCEL in the cycle in which
COMMIT_STATUS shows the refusal. A checked list has not joined by then and runs on
unchanged. A written list that was not checked, because its new length or cycle time is
0, can already have joined and returns to its old list by the rules above.

A CANCEL while a list is held after a time step lets the list resume with the old list at
the ``R`` of the step, also when a pending commit with ``T`` inside the hold has already
been joined (see `Time steps`_). The held state then lasts until ``R``. When the CANCEL
comes less than 340 cycles before ``R``, the held state can last until the cycle after the
resume is ready, as for a slow block time. A CANCEL in the flip cycle is too late, and the
commit completes.

Time steps
~~~~~~~~~~

A time step (see `Time`_) does not restart a list. The port holds the state it shows for a
fixed time and then resumes the list in its own phase, at the entry in force at the new
time. Let ``Ts`` be the block time of the first cycle whose block time takes the exact value
after the step (see `Time`_), and ``R = Ts + 4,096`` ns the resume time. For a port whose running list has length 1 or more
and cycle time 1 or more, with start ``P`` and cycle time ``C``:

* From ``Ts`` until ``R``, the port shows the held state. Its gate states are those of the
  list at the block time of the cycle before the step, and its hold state is the value of
  ``hold_o`` in the cycle of the step.
* From ``R`` on, the port shows the list started again at ``S``, the last boundary
  ``P + n * C`` at or before ``R``, with hold state 0 before its first segment. ``n`` is
  any integer, so after a backward step ``S`` can lie before ``P``. The following cycles
  keep the boundaries ``P + n * C``. The segment that covers ``R`` has the hold state it
  has in the list started at ``S``, also after set-gate-states, and never takes the hold
  state of the held segment.
* On the timeline the held state forms one segment ``[Ts, R)``, followed by the segment of
  the resumed list that covers ``R``, which starts at ``R``. When a pending commit has its
  ``T`` after ``Ts`` and before ``R``, the held segment is ``[Ts, T)`` instead, followed by
  the new list's first segment (see below). The end of the held segment counts as a close
  for every class that the segment after it does not open.
* A backward and a forward step are handled in the same way.

The guard band and the advanced edges of ``hold_o`` are taken on this timeline from 400
cycles after the step. Before that the window is being built:

* No class passes the guard band at the block time of the cycle of the step, so no frame
  is started at a check made on it and none is chosen on the look-ahead. When a commit of a
  written list is pending, the same holds at the block times of the 5 cycles after the
  step, until the effective time is known again.
* Until the resume is ready, at most 340 cycles after the step, the window holds only the
  held segment, followed by the new list once a pending ``T`` inside the hold is known. The
  end of the held segment counts as a close as given above, and ``hold_o`` keeps its value
  apart from the advanced edges of the new list.
* After that a close can be reported earlier than the timeline gives, but never later.
* An edge of ``hold_o`` whose advanced time falls within the first 400 cycles after the
  step can come late, but no later than 400 cycles after the step.

The resume is exact while the block time advances by at most 12 ns a cycle on average
after the step, so that the 340 cycles end before ``R``. Otherwise the held state lasts
until the cycle after the resume is ready, and the list's state at that time follows. A new
step before ``R`` begins the resume again from the new ``Ts``. While the port still shows
the held state of the first step, that state stays held. When a pending commit has already
ended the held state at ``T``, the port holds the state it shows in the cycle of the new
step instead, as for a first step. A port whose list has length 0 or cycle time 0 is not
affected by a step.

A commit pending across a step keeps its effective time ``T``, and it flips in the first
cycle whose block time is at or after ``T``. A commit armed after the step and before
``R`` is treated in the same way as one pending across the step, from the time its
effective time is known (see `Commit of a list`_). A written list then behaves as follows:

* If ``T`` is at or after ``R``, the old list resumes at ``R``. Its cycle in force at ``R``
  counts as a cycle whose decision was taken before the effective time was known, so it is
  cut at ``T`` if ``T`` falls inside it. The following cycles decide as usual.
* If ``T`` is after ``Ts`` and before ``R``, the held state ends at ``T`` and the new list
  starts its first cycle at ``T``, with ``P = T``.
* If the step takes the block time to or past ``T``, the commit flips in the cycle of the
  step, or in the first cycle in which COMMIT_EFF is final and the list check has ended if
  that is later (see `Commit`_). The new list resumes at ``R`` with ``P = T`` after a flip
  in the cycle of the step. A later flip finds the list not joined, and the port is held
  from the flip as given in `Commit of a list`_.

When ``T`` is less than 16 clock cycles after the step, the commit can flip before the
engine has seen the step's effect on it. That flip also finds the list not joined, and the
port is held from the flip in the same way.

Credit-based shapers
~~~~~~~~~~~~~~~~~~~~

Each port has two credit-based shapers (IEEE 802.1Q-2022, 8.6.8.2 and Annex L). Shaper
``s`` is enabled by PORT_CBS_CTRL and shapes one class of the port, its class ``c``. A
shaped class is eligible for a choice only while its credit is zero or more, and strict
priority then picks among the eligible classes of each stream as for unshaped classes.
When both shapers are enabled for the same class, shaper 1 is ignored. A disabled shaper
holds a credit of 0 and does not affect its class.

The shaper works on the time the port needs for a frame, the wire time ``W`` of the
frame's ``copy_len`` at the operational PORT_SPEED (see `Guard band`_), so a frame is
charged for its preamble, delimiter, FCS, padding and inter-frame gap. The charge is made
when the scheduler chooses the frame for an egress context (the selection), not when its
first beat leaves, so that the next frame of the class is never chosen against credit
that is already spent.

Units and registers
^^^^^^^^^^^^^^^^^^^

The credit is a signed count in units of 2\ :sup:`-20` bit. Slopes are in units of
2\ :sup:`-20` bit per nanosecond of block time (953.67 bit/s), and the credit limits in
bits.

.. list-table:: Shaper parameters of shaper ``s``
   :header-rows: 1
   :widths: 18 14 68

   * - Register
     - Symbol
     - Meaning
   * - PORT_CBS_IDLE\ *s*
     - ``I``
     - idle slope, the rate at which credit is gained
   * - PORT_CBS_SEND\ *s*
     - ``S``
     - send slope as a magnitude, the rate at which credit is spent while the class sends
   * - PORT_CBS_HI\ *s*
     - ``H``
     - high credit in bits, the credit never rises above ``H * 2^20``
   * - PORT_CBS_LO\ *s*
     - ``L``
     - low credit as a magnitude in bits, the credit never falls below ``-L * 2^20``

Software computes the values without a divide in the block. For an idle slope of ``r``
bit/s on a port of ``R`` bit/s:

* ``I = round(r * 2^20 / 10^9)``, for example 104,858 for 100 Mb/s;
* ``S = P - I``, where ``P`` is the port rate in the same unit: 10,485,760 at 10G,
  2,621,440 at 2.5G, 1,048,576 at 1G and 104,858 at 100M;
* ``H = ceil(maxInterferenceSize * r / R)`` and ``L = ceil(maxFrameSize * (R - r) / R)``
  (802.1Q-2022, Annex L), with the sizes in bits counted as ``8 * (max(B, 60) + 24)`` for a
  frame of ``B`` bytes, as in ``W``.

When the class's gate is not open all the time, 802.1Q-2022, 8.6.8.2 scales the idle
slope by the ratio of the cycle time to the class's open time, and software writes ``I``
and ``S`` already scaled.

Credit rules
^^^^^^^^^^^^

Each enabled shaper holds a credit ``C`` and a send window ``Wr`` in nanoseconds. Both are
0 after reset. In every cycle ``k`` the block time advances by ``d = now(k) - now(k - 1)``
when that difference is 0 to 31 ns, and by ``d = 0`` otherwise (a time step). The rules of
cycle ``k``, with ``Hc = H * 2^20`` and ``Lc = -L * 2^20``, are:

1. If a frame of class ``c`` is selected in cycle ``k``, ``C`` becomes
   ``max(C - S * W, Lc)`` and ``Wr`` becomes ``min(Wr + W - d, 524287)`` while gate ``c`` is
   open, or ``min(Wr + W, 524287)`` while it is closed. The frame's window is thus appended
   to the window that still runs, and the advance of the selection cycle is the first part
   of the two. Nothing else changes in that cycle.
2. Otherwise, while gate ``c`` is open, the advance is split between the send window and
   idle time: ``u = min(Wr, d)``, ``Wr`` becomes ``Wr - u``, and ``a = d - u`` nanoseconds
   count as idle. While gate ``c`` is closed, ``Wr`` is unchanged and ``a = 0``.
3. If the queue of class ``c`` holds a frame, ``C`` becomes ``min(C + I * a, Hc)``.
4. If the queue is empty and ``C`` is negative, ``C`` becomes ``min(C + I * a, 0)``.
5. If the queue is empty, ``C`` is positive and ``Wr`` is 0 (after step 2), ``C`` becomes 0.

Every product and sum is exact, so no credit is lost to rounding, and the only rounding is
the ceiling in ``W``. A queue holds a frame from the cycle after the frame's admission
until the cycle after its selection. Gate ``c`` in cycle ``k`` is the state of the port's
list at ``now(k - 1)``, as the start check sees it (see `Gates and hold at the port`_). A
credit above ``Hc`` (after a commit that lowers ``H``) is held while the class's queue is
empty and brought down to ``Hc`` in the first cycle of rule 3.

The shaper runs the rules of cycle ``k`` in a pipeline and holds their result from cycle
``k + 7`` on, and the choice sees that credit in the same cycle. So that a selection is
never made against a credit that does not yet count it, a class whose frame was selected
in cycle ``k`` is not chosen again in cycles ``k + 1`` to ``k + 6``.

Rule 1 spends the credit of the whole frame at the selection and rule 2 holds the credit
during the frame's wire time, so the credit after the window equals that of the continuous
model of 8.6.8.2, in which credit falls at the send slope while the frame is sent. A class
with enough credit for two frames can therefore have its second frame chosen right after
the first and sent back to back. The second window is appended to the first, so the credit
is held until the wire time of both frames has passed, as when they are sent one after the
other. The window also stands for the time the frame waits behind a frame of another class
on its stream, so a frame chosen while its stream is busy with another class starts
accruing credit again before its own transmission has ended.

A frame is sent only while its gate is open, and 8.6.8.2 neither spends nor gains credit
while the gate is closed. Rule 2 therefore stops the window as well as the idle time while
gate ``c`` is closed. A frame chosen up to the egress lead before its gate opens (see
`Gates and hold at the port`_) is charged at its selection, its credit and window stay as
they are until the opening, and the window then runs out about 2 cycles before the frame
ends at line rate. The same holds for a frame that waits in its context for a later window.

Timing of the choice
^^^^^^^^^^^^^^^^^^^^

When the rules make the credit of a waiting class zero or more in cycle ``k``, and every
other condition for its choice holds, the frame is selected in cycle ``k + 8``, or later
while the queue manager serves other ports first. The credit it gains in those cycles
carries over, so the delay does not lower the long-term rate: a backlogged class sends on
average one frame every ``W * P / I`` ns when its frames all have wire time ``W``. On a
stream that is idle at the selection, with its gate open, its MAC ready and no other
context reading cells, the first beat of the frame becomes valid 9 to 16 cycles after
the selection. A reference model that places each selection 12 cycles before the frame's
first beat therefore places it within 4 cycles, and it predicts the start of each frame of
a backlogged shaped class on an otherwise idle port to within 16 cycles.

The choice is made ahead of the start, when the stream's egress context can take a frame
(see `Gates and hold at the port`_). On a busy stream that is when every cell of the frame
ahead has been requested, about two cells before that frame ends. Behind a frame of another
class, the window of a frame chosen there therefore starts that much before the frame's
own start, and behind a frame of its own class it follows that frame's window. A shaped class whose credit
turns positive after a lower class was chosen for the stream waits behind that frame. The
guard band is one of the conditions of the choice: a frame whose credit reaches zero too
late in a window to end before the gate closes is chosen in a later window, as soon as its
gate and guard band allow it, with its credit frozen while the gate is closed.

Commits and time steps
^^^^^^^^^^^^^^^^^^^^^^

The shaper registers are scheduling settings and act from the operational bank. With the
flip at the end of cycle ``k`` (see `Commit`_), the rules of cycle ``k`` and of every
earlier cycle use the old slopes, limits and PORT_SPEED, including the charge of a frame
selected in cycle ``k``, and the rules of cycle ``k + 1`` on use the new ones. A shaper
whose enable bit or class in PORT_CBS_CTRL changes at the flip restarts in cycle ``k + 1``.
In the cycle of the restart ``C`` and ``Wr`` become 0 and no other rule runs, except that
a frame of the new class selected in that cycle is charged by rule 1 from ``C = 0``. Every
other shaper keeps its credit and window across the flip. A time step does not change any
credit. The cycle in which the block time jumps counts no time, and the gate states held
after a step (see `Time steps`_) act on the credit like any other gate state.

Registers
---------

All registers are 32 bits wide. The port registers and MAX_FRAME_LEN are double banked
like the tables. A read of the admin address returns the admin bank, and a read-only
operational copy sits 0x80 above it in the same block. At a flip the admin bank becomes
operational, and the sync after it copies the operational bank back into the admin bank.
Per-frame settings (PVID, default PCP, VLAN filter enable, learning enable, priority map
and MAX_FRAME_LEN) bind to the frame's version. Scheduling settings (PORT_SPEED,
PORT_PREEMPT, PORT_QUEUE_LIMIT, PORT_LIMIT, PORT_HOLD_ADV, PORT_REL_ADV, PORT_CBS_CTRL, the
shaper parameters and PORT_MAX_SDU) act from the operational bank at the time they are
used. PORT_GCL_LEN, PORT_CYCLE_TIME and
PORT_CYCLE_EXT belong to the port's list and act when the list starts, see
`Commit of a list`_. AGE_CTRL and AGE_PERIOD are not banked and act at once.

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
     - bit 0 armed, bit 1 syncing, bit 2 last commit done, bit 3 last arm error, bit 4
       last arm refused by the list check, bit 5 last arm refused by the advance bound,
       bits 15:8 refused ports (bit ``8 + p`` for port ``p``)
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
   * - 0x18
     - PORT_GCL_LEN
     - RW
     - 0
     - bits 8:0 number of entries of the gate control list, 0 to 256 (a value above 256
       acts as 256)
   * - 0x1C
     - PORT_CYCLE_TIME
     - RW
     - 0
     - cycle time of the list in ns
   * - 0x20
     - PORT_CYCLE_EXT
     - RW
     - 0
     - cycle-time extension of the list in ns
   * - 0x24
     - PORT_HOLD_ADV
     - RW
     - 0
     - bits 11:0 hold advance in ns, bounded at a commit (see `Commit`_)
   * - 0x28
     - PORT_REL_ADV
     - RW
     - 0
     - bits 11:0 release advance in ns, bounded at a commit (see `Commit`_)
   * - 0x2C
     - PORT_CBS_CTRL
     - RW
     - 0
     - bit 0 shaper 0 enable, bits 6:4 shaper 0 class, bit 8 shaper 1 enable, bits 14:12
       shaper 1 class
   * - 0x40 + 4c
     - PORT_MAX_SDU\ *c*
     - RW
     - 0
     - bits 11:0 maximum SDU of class ``c`` (0 to 7) in bytes of ``copy_len``, 0 for no
       limit
   * - 0x60 + 0x10s
     - PORT_CBS_IDLE\ *s*
     - RW
     - 0
     - bits 23:0 idle slope of shaper ``s`` (0 or 1) in 2\ :sup:`-20` bit/ns
   * - 0x64 + 0x10s
     - PORT_CBS_SEND\ *s*
     - RW
     - 0
     - bits 23:0 send slope magnitude of shaper ``s`` in 2\ :sup:`-20` bit/ns
   * - 0x68 + 0x10s
     - PORT_CBS_HI\ *s*
     - RW
     - 0
     - bits 19:0 high credit of shaper ``s`` in bits
   * - 0x6C + 0x10s
     - PORT_CBS_LO\ *s*
     - RW
     - 0
     - bits 19:0 low credit magnitude of shaper ``s`` in bits

The counters of port ``p`` are read-only words at ``0x2000 + 0x80 p + 4 i``, where ``i``
is the counter index of `Counters`_, and its per-class counters are at
``0x2400 + 0x40 p + 4 j`` (see `Per-class counters`_).

Tables
------

Tables are reached through one table access engine. Software writes TBL_INDEX and
TBL_DATA0 to TBL_DATA15, then writes TBL_CMD with the table, the operation, the view and
bit 31 set. A TBL_CMD write with bit 31 clear only stores the fields. The busy flag
(TBL_STATUS bit 0, STATUS bit 3, TBL_CMD bit 31) is set from the next cycle until the
command ends. Then TBL_STATUS holds the status and the result index, and IRQ_STATUS bit 3
is set, whatever the status. For READ and LOOKUP the response entry replaces TBL_DATA, with
TBL_DATA15 bit 31 set if the entry is valid in the view read. It is always set for the
direct-indexed tables. Other operations leave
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
   * - TBL_GCL
     - 9
     - READ, WRITE
     - ``port * 256 + entry``, 0 to 2047
     - ``gcl_entry_t``, 42 bits
   * - TBL_GATE
     - 5
     - READ, WRITE
     - gate, 0 to 255
     - ``gate_entry_t``, 89 bits
   * - TBL_GATE_LIST
     - 6
     - READ, WRITE
     - pool entry, 0 to 1023
     - ``gate_list_entry_t``, 37 bits
   * - TBL_METER
     - 7
     - READ, WRITE
     - meter, 0 to 511
     - ``meter_entry_t``, 92 bits
   * - TBL_STREAM_CNT
     - 10
     - READ
     - stream handle, 0 to 1023
     - ``stream_cnt_t``, 192 bits
   * - TBL_RCVY
     - 8
     - READ, WRITE
     - stream handle, 0 to 1023
     - ``rcvy_cfg_t``, 77 bits
   * - TBL_RCVY_CNT
     - 11
     - READ
     - stream handle, 0 to 1023
     - ``rcvy_cnt_t``, 272 bits

Any operation not listed for a table, and any other table identifier, ends with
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
  view of a static entry. TST_NOT_FOUND if there is no learned entry and no static entry
  valid in the admin view.
* LOOKUP (data ``mac``, ``vid``): returns the slot and the entry in the selected view.
* READ (index = slot): returns the slot's entry in the selected view. TST_BAD_INDEX above
  8191.
* FLUSH (data ``ports``): removes every learned entry whose port is in ``ports``, or
  every learned entry when ``ports`` is zero. Static entries stay. A FLUSH ends when its
  sweep ends.

A new key, learned or inserted, takes the lowest-numbered way whose candidate slot is
free. When all four hold other keys, the engine makes room by relocation. It picks one
learned entry among the candidates and looks for a free slot among that entry's other
candidates. If there is none, it picks one of the learned entries there in turn, and so on
along a chain of at most 32 entries (8 for a learn while a sweep runs or waits, see
`Learning and aging`_). The choices among learned entries are pseudo-random, a slot is
used at most once in a chain, and static entries never move. When the chain ends in a free
slot, its entries are moved one at a time, the last one first, and the new key takes the
first slot of the chain. The learn fails, or INSERT ends with TST_FULL, only if no such
chain is found.

A moved entry keeps its port, age and validity. It is written into its new slot before its
old slot is overwritten, so a key being moved is held for a few cycles in two slots with
the same contents. A frame lookup in any cycle of a relocation therefore finds every
resident key with its own result, and a frame to a moving address is never flooded. A
relocation is part of the request that needs it. Other learns, table commands and sweep
rows wait until it ends, so LOOKUP and READ never see a key in two slots, and a waiting
table command runs before the rest of the learn queue. A key's slot can change whenever
another key is learned or inserted, so software finds a key by LOOKUP rather than by a
slot it remembers.

A sweep's next row changes only between requests. It stays fixed while a chain moves, and
no sweep write falls between the read and the write of a chain. While an aging sweep runs,
a learned entry moves only between two rows that are both below the sweep's next row or
both at or above it. While a FLUSH runs, the same holds for a learned entry of a flushed
port. The sweep therefore visits every entry it acts on exactly once. Other entries, and
every entry during the sync, move freely, because those sweeps leave them unchanged.
Relocation finds room less often while an aging sweep runs. In the lookup unit testbench,
24% to 25% of the learns made during an aging sweep of a table filled to its first failure
(about 90% of the slots) failed on seeds 1 to 3.

A scan of the table by READ is not atomic. A learn between two READs can move a resident
key from a slot not yet read to one already read, or the reverse, so the scan can miss a
key or return it twice. A scan that must be exact is made with learning disabled on every
port, after the learn queue has drained (8,800 cycles at most), or by LOOKUP of each key.

When a key that had no entry is inserted and then deleted before the next commit, its slot
is free at once. The slot can then be taken by learning and relocation, and a later learn
of the key makes a learned entry in its first free candidate, which can be the same slot.
A key that had a learned entry before the INSERT keeps a static entry that is valid in the
operational view only, with the learned port as its mask. It is not learned while that
entry exists, and the sync after the next commit frees the slot.

Any four keys fit, because fewer than four other keys cannot take all four candidate slots
of a key. Beyond that the capacity depends on the keys and is not guaranteed. The lookup
unit testbench learns random addresses one at a time, each after the previous one has
ended, with lookups at full rate and no sweep running, and requires the first failure at
no fewer than 6,964 entries (85% of the slots, rounded up). On its seeds 1 to 3 the first
failure came at 7,380 to 7,426 entries (90.0% to 90.6%). A request that finds the learn
queue full also fails and is counted in LEARN_FAIL, so with one new address in every frame
at the full frame rate, failures can start below 85%.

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
release every field acts on frames.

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

Stream gate table
~~~~~~~~~~~~~~~~~

TBL_GATE is indexed by gate, 0 to 255, and TBL_GATE_LIST by pool entry, 0 to 1023. Both
take READ and WRITE, are double banked and are all zero after reset. An interval of an
entry whose gate runs is counted from the entry's start, in nanoseconds.

.. list-table:: ``gate_entry_t`` (89 bits)
   :header-rows: 1
   :widths: 22 14 8 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``cycle_ext``
     - 88:57
     - 32
     - DATA2[24:0], DATA1[31:25]
   * - ``cycle_time``
     - 56:25
     - 32
     - DATA1[24:0], DATA0[31:25]
   * - ``count``
     - 24:15
     - 10
     - DATA0[24:15]
   * - ``start``
     - 14:5
     - 10
     - DATA0[14:5]
   * - ``state.open``
     - 4
     - 1
     - DATA0[4]
   * - ``state.ipv_valid``
     - 3
     - 1
     - DATA0[3]
   * - ``state.ipv``
     - 2:0
     - 3
     - DATA0[2:0]

``state`` is the gate's state when it has no running list. ``cycle_time`` and
``cycle_ext`` are in nanoseconds.

.. list-table:: ``gate_list_entry_t`` (37 bits)
   :header-rows: 1
   :widths: 22 14 8 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``interval``
     - 36:5
     - 32
     - DATA1[4:0], DATA0[31:5]
   * - ``state.open``
     - 4
     - 1
     - DATA0[4]
   * - ``state.ipv_valid``
     - 3
     - 1
     - DATA0[3]
   * - ``state.ipv``
     - 2:0
     - 3
     - DATA0[2:0]

Meter table
~~~~~~~~~~~

TBL_METER is indexed by meter, 0 to 511, takes READ and WRITE, is double banked and is
all zero after reset. READ returns the meter's mark-all-red flag in data bit 92
(DATA2[28]), just above ``meter_entry_t``, in either view.

.. list-table:: ``meter_entry_t`` (92 bits)
   :header-rows: 1
   :widths: 22 14 8 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``mark_red_en``
     - 91
     - 1
     - DATA2[27]
   * - ``drop_yellow``
     - 90
     - 1
     - DATA2[26]
   * - ``color_aware``
     - 89
     - 1
     - DATA2[25]
   * - ``coupling``
     - 88
     - 1
     - DATA2[24]
   * - ``ebs``
     - 87:68
     - 20
     - DATA2[23:4]
   * - ``cbs``
     - 67:48
     - 20
     - DATA2[3:0], DATA1[31:16]
   * - ``eir``
     - 47:24
     - 24
     - DATA1[15:0], DATA0[31:24]
   * - ``cir``
     - 23:0
     - 24
     - DATA0[23:0]

Per-stream counters
~~~~~~~~~~~~~~~~~~~

TBL_STREAM_CNT is indexed by stream handle, 0 to 1023, and takes READ only. The view bit
is ignored. READ returns six 32-bit counters of the stream filter, which wrap and are
cleared by reset only. A frame counts in them when it has a stream and is not dropped by
the ingress VLAN filter.

.. list-table:: ``stream_cnt_t`` (192 bits)
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Position
     - Counts frames of the stream
   * - ``red``
     - DATA5
     - dropped by the meter (DROP_METER_RED)
   * - ``not_passing_sdu``
     - DATA4
     - that failed the maximum SDU check (DROP_SDU)
   * - ``passing_sdu``
     - DATA3
     - that passed the maximum SDU check
   * - ``not_passing``
     - DATA2
     - that passed the SDU check and found the gate closed (DROP_GATE_CLOSED)
   * - ``passing``
     - DATA1
     - that passed the SDU check and the gate
   * - ``matching``
     - DATA0
     - all

A READ returns for each counter a value it had between the command's start and its end.
The six values of one READ come from one cycle, so ``matching`` equals
``passing_sdu + not_passing_sdu`` and ``passing_sdu`` equals
``passing + not_passing`` in every response (modulo 2\ :sup:`32`).

Gate control list table
~~~~~~~~~~~~~~~~~~~~~~~

TBL_GCL holds the gate control lists of the eight ports, 256 entries each, in an admin and
an operational bank. After reset every entry is zero in both banks. READ takes the view
from TBL_CMD, and WRITE goes to the admin bank. An index above 2047 ends with
TST_BAD_INDEX. Only the first PORT_GCL_LEN entries of a port are used, see
`Scheduled traffic`_. A READ of a port's entries in the admin view while the port's list is
under the check of an ARM (see `Commit`_) waits, with the busy flag set, until the check
ends.

.. list-table:: ``gcl_entry_t`` (42 bits)
   :header-rows: 1
   :widths: 18 16 10 56

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
   * - ``op``
     - 41:40
     - 2
     - DATA1[9:8]
   * - ``gates``
     - 39:32
     - 8
     - DATA1[7:0]
   * - ``interval``
     - 31:0
     - 32
     - DATA0[31:0]

.. list-table:: Gate operations (``gcl_op_e``)
   :header-rows: 1
   :widths: 10 30 60

   * - Code
     - Name
     - Hold state of the segment
   * - 0
     - GCL_SET_GATES
     - unchanged
   * - 1
     - GCL_SET_AND_HOLD
     - 1
   * - 2
     - GCL_SET_AND_RELEASE
     - 0
   * - 3
     - (reserved)
     - unchanged, as GCL_SET_GATES

The hold state is that of the entry's segment. An entry that forms no segment changes no
state, the hold state included (see `Timeline`_).

Recovery parameter table
~~~~~~~~~~~~~~~~~~~~~~~~

TBL_RCVY is indexed by stream handle, 0 to 1023, and is all zero after reset. It holds the
parameters of the stream's sequence recovery (see `Sequence recovery`_ and
`Recovery timers`_). It is banked like TBL_STREAM, and a WRITE marks the stream as changed
at the next flip.

.. list-table:: ``rcvy_cfg_t`` (77 bits)
   :header-rows: 1
   :widths: 22 12 8 20 38

   * - Field
     - Entry bits
     - Width
     - TBL_DATA position
     - Meaning
   * - ``latent_paths``
     - 76:73
     - 4
     - DATA2[12:9]
     - number of member streams (paths), 0 acts as 1
   * - ``latent_en``
     - 72
     - 1
     - DATA2[8]
     - latent error detection enable
   * - ``take_no_seq``
     - 71
     - 1
     - DATA2[7]
     - frames without an R-TAG pass
   * - ``hist_len``
     - 70:65
     - 6
     - DATA2[6:1]
     - vector history length, 1 to 32
   * - ``match_alg``
     - 64
     - 1
     - DATA2[0]
     - 0 vector algorithm, 1 match algorithm
   * - ``latent_reset_period``
     - 63:48
     - 16
     - DATA1[31:16]
     - ticks between latent error resets
   * - ``latent_period``
     - 47:32
     - 16
     - DATA1[15:0]
     - ticks between latent error tests
   * - ``latent_diff``
     - 31:16
     - 16
     - DATA0[31:16]
     - largest difference that is not a latent error
   * - ``reset_ticks``
     - 15:0
     - 16
     - DATA0[15:0]
     - reset timeout in ticks of 65,536 ns, 0 disables it

Recovery counter table
~~~~~~~~~~~~~~~~~~~~~~

TBL_RCVY_CNT is indexed by stream handle, 0 to 1023, and answers READ only, with the view
bit ignored. It returns the stream's recovery counters and its next generated sequence
number. The counters are 32 bits wide, wrap, and are cleared only by a reset. Counter
``k`` is in TBL_DATA\ *k*, and ``gen_seq`` is in DATA8[15:0].

.. list-table:: ``rcvy_cnt_t`` (272 bits)
   :header-rows: 1
   :widths: 8 18 74

   * - Word
     - Field
     - Counts, per stream
   * - 0
     - ``passed``
     - frames passed by recovery, tagless frames included
   * - 1
     - ``discarded``
     - frames discarded by recovery (DROP_SEQ_DISCARD), rogue and tagless ones included
   * - 2
     - ``out_of_order``
     - passed frames that were out of order
   * - 3
     - ``rogue``
     - frames discarded by the vector algorithm as outside the history
   * - 4
     - ``lost``
     - numbers that left the vector history without being received
   * - 5
     - ``tagless``
     - frames without an R-TAG
   * - 6
     - ``resets``
     - resets by the reset timeout (not by commits or the block reset)
   * - 7
     - ``latent_resets``
     - latent error resets
   * - 8
     - ``gen_seq``
     - the next generated sequence number (16 bits)

A frame that passes recovery and is then dropped as DROP_NO_DEST is counted in
``passed``. These invariants hold per stream once the block is idle, before any counter
wraps: ``passed`` plus ``discarded`` equals the frames that reached recovery, and the sum
of ``discarded`` over all streams equals the sum of DROP_SEQ_DISCARD over all ports.

Commit
------

Software stages changes in the admin views: the tables TBL_SID (results and key validity),
TBL_FDB (static entries), TBL_VLAN, TBL_STREAM, TBL_RCVY, TBL_GATE, TBL_GATE_LIST,
TBL_METER and TBL_GCL, the port registers and MAX_FRAME_LEN. It then writes COMMIT_TIME
and COMMIT_CYCLE and sets ARM in COMMIT_CTRL. How each gate control list changes at the
effective time is given in `Commit of a list`_.

The engine decides an ARM with a lead of 4,000 ns, taking ``now`` as the block time of
the setup phase of the ARM write. If a table command is busy at the ARM write, the commit
waits armed and the same decision is made in the cycle after the command ends, with
``now`` of that cycle.

* If COMMIT_TIME, an unsigned block time, is at or after ``now + 4000``, the effective
  time is COMMIT_TIME.
* Else, if COMMIT_CYCLE is zero, the arm fails.
* Else the effective time is the first ``COMMIT_TIME + N * COMMIT_CYCLE`` at or after
  ``now + 4000``.

The arm also fails, whatever the effective time, when the admin PORT_HOLD_ADV or
PORT_REL_ADV of any port is above 640.

An ARM write that does not end with ``pslverr_o`` clears COMMIT_STATUS bit 2 and every ARM
decision clears bits 3, 4 and 5 and bits 15:8. A failed arm leaves the commit not armed and sets COMMIT_STATUS bit 3
and IRQ_STATUS bit 1. A failure for the advances also sets COMMIT_STATUS bit 5, and bits
15:8 show the ports whose PORT_HOLD_ADV or PORT_REL_ADV is above 640. A failed arm, and an
effective time taken from COMMIT_TIME, are visible to a read that directly follows the ARM
write. In the third case the effective time is computed one bit a cycle and is in
COMMIT_EFF_LO and COMMIT_EFF_HI 67 cycles after the ARM write, with COMMIT_STATUS bit 0 set
meanwhile. Every outcome of the decision apart from a refusal by the list check (see
below) is visible within 100 cycles of the ARM write (later if a table command was busy).
COMMIT_STATUS bit 0 stays set until the flip, and COMMIT_EFF keeps its value after the
flip and after a refusal. A write with both ARM and CANCEL set arms the commit when none is
armed, and ends with ``pslverr_o`` when one is armed or syncing.

An accepted ARM starts the list check in the cycle of its decision, alongside the
computation of a past effective time. The admin list of every port whose list is written
(see `Commit of a list`_) and whose admin PORT_GCL_LEN and PORT_CYCLE_TIME are both 1 or
more is checked against the rules of `Timeline`_, all ports at once. The check ends, and a
refusal shows in COMMIT_STATUS, within 800 cycles of the ARM decision. When a list breaks a
rule, the commit is refused. It is disarmed as by a CANCEL, COMMIT_STATUS bits 3 and 4 and
IRQ_STATUS bit 1 are set, and COMMIT_STATUS bits 15:8 show the ports whose lists were
refused. A CANCEL during the check stops it and disarms the commit without setting these
bits. A CANCEL while the flip waits for the check is a CANCEL during the check.

When the block time reaches the effective time before the check ends, the flip waits for
the end of the check, as it waits for the computation of a past effective time.
`Commit of a list`_ gives the rate of the block time below which this never happens and
what the port shows meanwhile.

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
at two cycles an entry. Under learning load the forwarding database part of the sync is a
sweep and can take up to the sweep bound of `Learning and aging`_ (656,734 cycles). When the
sync ends, COMMIT_STATUS bit 2 and IRQ_STATUS bit 0 are set and the next commit can be armed.

While a commit is armed or syncing, admin register writes end with ``pslverr_o``, table
WRITE, INSERT, DELETE and FLUSH end with TST_LOCKED, and a second ARM ends with
``pslverr_o``. READ and LOOKUP work in either view while the commit is armed, apart from
the wait of a TBL_GCL READ for the list check (see `Gate control list table`_). During the
sync a READ or LOOKUP is held with the busy flag set and runs when the sync ends.
CANCEL while armed, before the flip, disarms the commit, and the admin views keep their
staged contents. A CANCEL in the flip cycle ``k`` is too late, and the commit completes.
CANCEL at any other time has no effect.

The sync also copies every operational gate control list into its admin bank. A time step
does not change an armed commit's effective time. The flip happens in the
first cycle whose block time is at or after it, so a forward step past the effective time
flips at once (or when the computation or the list check ends, if the step came during
it) and a backward step delays the flip.

Counters
--------

Each port has 20 counters that wrap. RX_BYTES and TX_BYTES are 64 bits wide, and the
others 32 bits. The index ``i`` is ``port_cnt_e``, and indices 20 and 21 hold the high
words of the byte counters.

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
     - frames refused by a closed stream gate
   * - 11
     - DROP_METER_RED
     - frames dropped by their meter (red, or yellow with ``drop_yellow``)
   * - 12
     - DROP_SEQ_DISCARD
     - frames discarded by sequence recovery
   * - 13
     - TX_ENQUEUED
     - copies admitted to a queue of this egress port
   * - 14
     - DROP_QUEUE_FULL
     - copies refused at this egress port
   * - 15
     - DROP_OVERRUN
     - copies discarded for the per-class maximum SDU, at admission or at the queue head,
       and copies discarded because they never fit a window of their class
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
     - new or moved addresses from this ingress port that could not be learned, for lack of
       a slot or because the learn queue was full
   * - 20
     - RX_BYTES_HI
     - bits 63:32 of RX_BYTES, as latched by the last read of index 1
   * - 21
     - TX_BYTES_HI
     - bits 63:32 of TX_BYTES, as latched by the last read of index 18

Indices 0 to 12 and 19 count on the ingress port, 13 to 18 on the egress port. A read of
index 1 returns bits 31:0 of RX_BYTES and latches bits 63:32 of the same cycle's value,
which index 20 returns until the next read of index 1 on that port. Index 18 and index 21
work the same way for TX_BYTES. The latches are 0 after reset, and a read of a high word
changes nothing. Events in
the same cycle are all counted. RX_BYTES adds the frame's length, or 4,095 for a longer
frame. A reset clears
every counter, and counters read during the initialization sweep return their current
counts. These invariants hold once the block is idle, before any
counter wraps:

* per ingress port, RX_FRAMES equals RX_PASSED plus the sum of indices 3 to 12;
* over all ports, the sum over passed frames of their destination count equals the sum of
  TX_EXPRESS, TX_PREEMPT, DROP_QUEUE_FULL and DROP_OVERRUN;
* per egress port, TX_ENQUEUED equals TX_EXPRESS plus TX_PREEMPT plus the copies discarded
  after their admission (see `Queuing and admission`_);
* every cell is freed once, so FREE_CELLS returns to 4,088 at idle (each port front end
  always holds the first cell of its next frame).

Per-class counters
~~~~~~~~~~~~~~~~~~

Each port has 16 per-class counters of 32 bits that wrap. Word ``j`` of port ``p`` is read
at ``0x2400 + 0x40 p + 4 j``. They count on the egress port, by the class of the queue the
copy was offered to.

.. list-table:: Per-class counters
   :header-rows: 1
   :widths: 10 24 66

   * - Word
     - Name
     - Counts on this port
   * - ``c`` (0 to 7)
     - TX_CLASS\ *c*
     - copies of class ``c`` completed on ``tx_e`` or ``tx_p``
   * - ``8 + c``
     - DROP_CLASS\ *c*
     - copies of class ``c`` refused or discarded at this port, as DROP_QUEUE_FULL or
       DROP_OVERRUN

A copy is counted in TX_CLASS\ *c* in the same cycle as in TX_EXPRESS or TX_PREEMPT, and in
DROP_CLASS\ *c* in the same cycle as in its drop counter. A reset clears them. Once the
block is idle, and before any counter wraps, the sum of TX_CLASS0 to TX_CLASS7 equals
TX_EXPRESS plus TX_PREEMPT, and the sum of DROP_CLASS0 to DROP_CLASS7 equals
DROP_QUEUE_FULL plus DROP_OVERRUN, on every port. Per-class byte counters are not
provided.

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
   * - Relocation against a sweep
     - The sweep's next row stays fixed while a chain moves, and an entry the sweep acts
       on never crosses it, so the sweep visits that entry exactly once.
   * - Relocation against a table command
     - The command waits until the relocation ends and runs before the rest of the learn
       queue.
   * - Relocation against a refresh
     - The refresh renews the key's entry in the slot where it is when the refresh is
       taken from the queue.
   * - Relocation against a scan by READ
     - A key moved between two READs can be missed or returned twice.
   * - Two sweeps of the forwarding database
     - One runs at a time. A FLUSH starts first when the running one ends, then the sync,
       then a due aging sweep.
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
   * - Two frames of one meter in consecutive cycles
     - They are metered one after the other in decision order, the second with the
       buckets left by the first.
   * - TBL_STREAM_CNT READ against frame events
     - The six counters of the response come from one cycle, before or after each event.
   * - Byte counter low-word read against a byte event
     - The returned low word and the latched high word come from the same cycle.
   * - Commit flip against a meter update
     - A written meter's first frame metered after the flip starts from full buckets. A
       frame metered in the flip cycle or earlier still updates the old buckets.
   * - Two frames of one stream from two ports
     - They are recovered in the order the decision pipeline takes them, which is free
       between ports. Under the vector algorithm two copies of one sequence number never
       both pass under one state. Under the match algorithm a number never passes twice in
       a row.
   * - Recovery timer visit against a frame of the same stream
     - Applied in pipeline order, either first. The reset timeout bounds in
       `Recovery timers`_ include this.
   * - TBL_RCVY_CNT read against recovery of a frame
     - The read returns the counters before or after the frame.
   * - Commit flip against frames of a changed stream in flight
     - Each frame is recovered against the state of its own version (see
       `Recovery and commits`_).
   * - TBL_GCL command against the list engines
     - The engines take the list RAMs first, and a command waits for a free cycle. A READ
       of the operational view returns the entry as it is used. A READ of a list under
       check waits for the check (see `Gate control list table`_).
   * - Commit flip against a frame held for its gate
     - A frame already chosen keeps its egress context, and its start is checked against
       the joined timeline, so it starts only in a window of the new list in which it fits,
       or is discarded when it fits none (see `Longest window`_).
