Test plan
=========

The block is verified at two levels. Each unit that carries a hard protocol has its own
self-checking Verilator testbench under ``dv/unit``. The top-level testbench under
``dv/tb`` drives all eight MAC client interfaces, the APB port and the PTP time, and
compares every output frame and counter with the transaction-level reference model in
``dv/model``, which is written from the specification. Assertions are on in every run.
In the pcap flow scapy writes input frames as pcap files (``dv/tests/cases/gen_frames.py``),
the model writes the expected headers of every egress frame, and tshark decodes the egress
pcaps as an independent header parser (``dv/tools/tshark_check.py``). The flow runs both on
the model alone and through the switch (pcap_tshark). Expected values come from the model or
from an independent reference inside a unit testbench, never from the design.

The receive model stamps every frame with the block time of the cycle in which its first
beat is accepted, that is the PTP input of three cycles earlier. The model binds the frame
to its version and looks up its stream gate at that time, as the specification does.

Top-level tests
---------------

The tests are listed with their seeds in ``dv/tests/tests.list`` and run by
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - unicast
     - an unknown destination floods and teaches the source, and the answer goes to one
       port
   * - flooding_learning
     - flooding of unknown unicast, broadcast and unregistered group addresses, learning
       with learning disabled on one port, station moves, a static group entry
   * - aging
     - entries that are not refreshed age out within the specified window and flood
       again, while refreshed entries stay
   * - learn_burst
     - every port teaches four addresses back to back, all ports at once, and each address
       is then reached by unicast alone
   * - vlan_filter_retag
     - ingress VLAN filtering, untagging, tag insertion and in-place rewrite, active
       destination edits, the SDU drop
   * - multicast_one_full
     - one destination of a broadcast stream is full, its copies are refused and counted,
       and every other destination receives every frame (DR-11)
   * - buffer_exhaustion
     - the shared buffer fills with every egress stalled, frames are dropped as
       DROP_NO_BUFFER, and every cell comes back after the stall ends
   * - mac_error_oversize
     - MAC errors, frames under 14 bytes, frames over MAX_FRAME_LEN and over 2,048 bytes
   * - apb_errors
     - every ``pslverr_o`` rule, writes that must change nothing, commit locking, the
       table busy window, an access in the first cycle after reset, a table command
       held during the initialization sweep
   * - random_backpressure
     - random traffic between learned hosts with random gaps and random egress
       backpressure on both streams (three seeds)
   * - reset_mid_traffic
     - four resets in line-rate unicast on all ports with frames open on receive and on
       both egress streams, one plain, one with a commit armed, one while the commit syncs
       and one while a table command runs. After each: an APB access in the first cycle
       after release, a table read held by the sweep, the aborted fragment, every cell
       free, every counter, register and table at its reset state, and no loss (DR-10,
       DR-21)
   * - reset_decision_sweep
     - one broadcast frame from a 10G port and a reset 0 to 48 cycles after its last beat,
       one reset per offset, so the frame is caught in every stage between its last beat
       and its copies on egress. After each reset no frame that entered before it leaves,
       and every counter and cell is at its reset state
   * - random_initial_state
     - every flop and RAM starts from a random value (``+verilator+rand+reset+2``) and
       the block still comes out of reset known and passes traffic
   * - dr4_sid_capacity
     - 1,024 random stream keys of every method, IPv6 included, all insert and are found
       with their own handles (DR-4)
   * - dr5_result_in_place
     - the stream identification table is filled until inserts fail, and results of
       existing keys still change in place (DR-5)
   * - dr6_latency_aligned
     - last byte in to first byte out on an idle 10G express path, with IPv4/UDP keys
       complete only in the last beat and every port finishing frames in the same cycles
       (DR-6, target 2)
   * - tx_two_contexts
     - express frames overtake a preemptable frame that the MAC merge model stalls
       mid-frame (DR-3)
   * - target_load_64, target_load_1518
     - full line rate on all eight ports at reduced frame counts (target 1)
   * - commit_under_traffic
     - six random commits under line-rate traffic on all eight ports, each changing VLAN
       tagging, priority maps, preemption status, stream identification entries and stream
       edits. Every copy is checked against the version of its first byte, with no loss
       or duplication (three seeds, DR-7, DR-22)
   * - commit_edit_binding
     - frames queued behind a stalled port keep the tagging, R-TAG and rewrite of their
       version across a commit, in both directions. Frames whose first beats fall on both
       sides of the flip take their own version, and the commit completes only after the
       last beat of a 100 Mb/s frame of the old version (DR-7, DR-22)
   * - learn_relocation
     - random addresses are learned under traffic up to 85% of the forwarding database
       (6,964 entries) while frames go to the addresses learned so far. No learn may fail
       and no frame to a learned address may flood (DR-20)
   * - fdb_insert_relocation
     - four learned addresses fill every candidate slot of a new key, three of them with
       free slots in other ways, and a static INSERT of the key relocates one of them and
       succeeds. Four static entries fill the slots of a second key, whose INSERT ends with
       TST_FULL and moves nothing. Slots come from the hash of the specification, and after
       a commit every address is reached on its own port alone
   * - pcap_tshark
     - scapy pcaps of untagged, single- and double-tagged frames, R-TAGs, IPv4 and IPv6
       with UDP and TCP, and streams of every identification method (null, source MAC and
       VLAN, active destination with rewrite, IPv4 and IPv6 with UDP ports) go through the
       switch. tshark decodes every egress frame and each header field is compared with
       the model (DR-23)
   * - gcl_gate_open_start
     - random lists on all eight ports, each window opening one backlogged class: the
       first frame of every window starts within 2 cycles of its opening and no frame
       breaks the start rule (target 3, two list cycles)
   * - gcl_commit_all_ports
     - new lists on all eight ports open class 7 at the effective time and close class 0
       there, three rounds at effective times off the old grids
   * - gcl_past_commit_extension
     - a past commit time rolled by COMMIT_CYCLE, stretched on ports with a long
       extension and cut on the others in one commit, then cut everywhere when the
       effective time is known too late for the stretch decision (DR-8). On a port whose
       entries reach past the cycle time, the stretched cycle keeps the segment that
       reaches ``S + C`` until ``T``, and no later entry changes the gates or ``hold_o``
   * - gcl_hold_express_open
     - ``hold_o`` rises ahead of a set-and-hold entry while the one preemptable frame of a
       window sized for it is in flight, the frame is held and express frames start at the
       opening (DR-3)
   * - gcl_guard_band_exact
     - a window sized so that one frame fits exactly by the start rule sends it at the
       opening, and one byte more waits for the next window, on every port
   * - gcl_guard_band_long_open
     - 1,514-byte frames on a 1G port flow at line rate through a class that is open in
       twenty 5 us entries (DR-1)
   * - gcl_commit_guard_band
     - long class 0 frames stop before an effective time at which the new list opens only
       class 7. From no list the class 7 frame leaves at once, from a list that keeps
       class 7 closed it starts at the effective time (DR-2)
   * - gcl_commit_hold_release
     - a commit inside a set-and-hold window, with new first entries that keep, release
       or set the hold, against ``hold_o`` in every cycle (DR-9)
   * - gcl_commit_unchanged_list
     - a commit that writes one list leaves the others running on their own grid (DR-17)
   * - gcl_late_start
     - MAC backpressure delays starts, and every first beat still passes a fresh check
       (DR-18)
   * - gcl_time_step_forward
     - a forward step of about one second and one of 40 ns, each seen while class 7 is
       closed: every port holds its gates and ``hold_o`` for 4,096 ns and then resumes at
       the entry in force on its own boundaries (DR-19)
   * - gcl_time_step_backward
     - the same for a backward step of about 100 us, one of 500 ns, which takes the block
       time back over times already seen, and a second step inside the hold of a first,
       after which the first held state lasts until 4,096 ns after the second
   * - gcl_cancel_in_phase
     - a commit cancelled after the engine has joined the new lists, on ports that would
       cut and ports that would stretch: class 7 opens on the old boundaries, ``hold_o``
       follows the old list and an always-open class sends back to back across the
       effective time
   * - dr7_gate_edit_binding
     - frames held by a closed gate across a commit keep the tagging of their first-byte
       version, and a class that turns express does not overtake its stalled preemptable
       frame (DR-7)
   * - cbs_idle_slope
     - two shaped classes with different idle slopes on a 10G and a 1G port: every frame is
       chosen with credit, every start on an idle stream falls where the replayed credit
       reaches zero, and each class sends at its idle slope
   * - cbs_gate_frozen
     - a shaped class whose gate closes with its credit negative starts after the opening
       only once the rest of its credit is regained, because the credit is frozen while
       the gate is closed
   * - cbs_burst
     - a shaped class gains credit behind long unshaped frames and sends a burst after
       each, never without credit, and no lower class is chosen after it had credit
   * - cbs_max_sdu
     - copies of exactly the per-class maximum SDU pass, one byte more is counted as
       DROP_OVERRUN, and of two copies queued before a commit that lowers the limit, the
       one still at the head after the flip is discarded, while the one taken for its
       egress context ahead of the opening may leave
   * - cbs_class_counters
     - random classes to every port with random maximum SDUs: TX_CLASS and DROP_CLASS
       against the model and the test's count, and their sums against the port counters
   * - cbs_credit_replay
     - frames of a shaped class queued before its gate opens on an idle 1G port, one frame
       a window. The credit is replayed cycle by cycle, and each frame starts exactly
       2 cycles after an opening when chosen ahead of it, or 9 to 16 cycles after the
       cycle 8 past its credit reaching zero. A commit inside a window doubles the idle
       slope, and the new slopes count from the cycle after the flip
   * - cbs_backlog_rate
     - one class of a 10G port fed back to back from the other 10G port, at four idle slopes
       and frame lengths. After the first 8 of 400 frames the mean spacing of the first
       beats is within 0.26 ns of ``W * P / I`` (94.44, 200.00, 143.14 and 216.00 ns), which
       is twice the 16-cycle start bound over the 391 intervals. Every frame is chosen with
       credit, and the frames and counters match the model (two seeds)
   * - cbs_backlog_high_slope
     - the same feed with idle slopes of 7.6 to 8.1 Gb/s and 61- to 67-byte frames, where the
       credit spent by a frame comes back within the choice delay, so frames are chosen
       while the window of the one before still runs. Over 80 frames a case, the mean
       spacing of the first beats from the second frame on is within 1.28 ns of
       ``W * P / I`` (90.12, 94.74, 88.31 and 88.75 ns)
   * - gcl_commit_long_head
     - a 1,518-byte copy waiting behind a closed gate is the head at a commit to 5 us
       windows and a 500-byte maximum SDU. It is discarded within 1 us and counted in
       DROP_OVERRUN and DROP_CLASS, and the short copies behind it leave in the new
       windows, the first at the first opening (DR-15)
   * - gcl_context_never_fits
     - the same long copy held in the preemptable egress context, because a hold stalled
       the frame ahead of it, is discarded from the context within 2 us of the end of the
       new list's walk. The class 4 copy blocked by the context starts only after the flip,
       and the short copies leave (DR-15)
   * - gcl_guard_band_short_entries
     - 1,518-byte frames on a 1G port through a class open in sixteen 2 us entries, while
       another class opens in every other one: every frame is sent in the open run, none
       is counted as DROP_OVERRUN, and every start is checked against the exact close
   * - gcl_longest_window_runs
     - classes open in runs of many short entries, across the cycle wrap and in every
       entry: a frame is discarded exactly when it misses the longest run of its class,
       and a class open in every entry discards nothing
   * - gcl_guard_band_across_commit
     - a class open from the end of the old list into the first entries of the new one,
       with cut and stretched cycles: a long frame runs across the effective time when
       it fits before the new list's first close, and waits when it does not
   * - gcl_hold_short_segments
     - hold and release advances up to 640 ns over lists of 128 ns segments, with
       ``hold_o`` compared with the model in every cycle
   * - gcl_commit_refused
     - commits refused for a segment shorter than 128 ns, for 13 entries in a row without
       a segment and for a hold advance above 640 ns: COMMIT_STATUS bit 3, bit 4 for a
       refused list or bit 5 for a refused advance, bits 15:8 and IRQ_STATUS bit 1, no
       flip, the old lists running in phase, and the next valid commit accepted with the
       bits cleared

   * - rcvy_two_paths_line_rate
     - two member streams on the 10G ports at line rate with loss, duplication, swapped
       neighbours and rogue copies, lost slots filled with frames dropped as no destination
       so the paths stay within the history; every number leaves once and the recovery
       counters match
   * - rcvy_history_once
     - random loss, repeats and late copies on two member streams sent in time slots,
       vector and match algorithms, against the at-most-once rule of each algorithm (two
       seeds)
   * - rcvy_seq_rollover_timeout
     - numbers wrap from 65,535 to 0 while the reset timer runs, and across a reset
       timeout, with a late copy from before the wrap
   * - rcvy_latent_error
     - no latent error while both paths deliver, IRQ_STATUS bit 2 and ``irq_o`` once one
       path is silent, and quiet again after the next latent error reset
   * - rcvy_commit_changed
     - across one commit a changed stream restarts from TakeAny and an unchanged stream
       loses and doubles nothing
   * - rcvy_commit_in_flight
     - a copy whose first byte precedes the flip is discarded under the old state, and the
       first new-version frame is taken by the new state (DR-16)
   * - rcvy_out_of_order_ahead
     - vector recovery with histories of 8, 16 and 32, one copy at a time and across the
       16-bit wrap. A number 2 or ``H - 1`` ahead counts ``out_of_order``, like one behind,
       and its clear history bits count as ``lost``. A duplicate, a number one ahead and a
       rogue number ``H`` ahead do not count ``out_of_order``. Every TBL_RCVY_CNT word is
       compared with the model (two seeds with different numbers)
   * - frer_rtag_tshark
     - sequence generation, splitting, inserted, kept and removed R-TAGs, decoded by
       tshark from the output pcaps
   * - meter_conformance
     - green, yellow and red boundaries, color-blind and color-aware, coupling, drop on
       yellow, mark all red, and the reset of a written meter at a commit
   * - meter_back_to_back
     - two frames of one stream from two ports reach one meter in consecutive cycles
       (DR-12)
   * - stream_gate_first_byte
     - gate states and internal priority values at first-byte times a few cycles around
       every transition, and a gate without a list
   * - stream_gate_short_intervals
     - 1,514-byte frames on a 1G port against 12 us gate intervals (DR-13)
   * - stream_gate_move_commit
     - a stream moved to another gate in the same commit as that gate's new schedule, with
       first bytes on both sides of the flip
   * - stream_gate_cancel_in_phase
     - a commit that would stretch or cut the cycles of two gates cancelled twice, before
       the stretch and after the cycle holding the effective time has begun: frames every
       microsecond around each cancel and effective time get the old list's state
   * - stream_gate_time_step
     - a forward, a backward and a repeated time step on two gates with opposite lists:
       frames up to 16 us after each step get the state held from before it, later ones
       the list's state on its own boundaries
   * - drop_reasons_balance
     - every drop reason in one run, with the per-port and per-stream counter balances
   * - commit_random_load
     - random commits under full load on all eight ports (target 4, four commits here)
   * - commit_random_all
     - random commits under full load that also write the port gate control lists, with
       every frame start and ``hold_o`` around each effective time checked on every port
       (target 4, four commits here)
   * - gcl_step_during_check
     - a forward step of 1 to 4 us while the list check of a written list of 256 entries
       runs, on a 10G port that drains a backlog of 64-byte frames under a list opening every
       class, with an admin READ of the list that waits for the check to show the step came
       during it: the next frame starts within 30 cycles of the step cycle (the six blocked
       block times, the choice and the start after it), every start passes the model's
       timeline, and the commit flips at its effective time with COMMIT_STATUS reading 0x4
       after the sync (two seeds)
   * - egress_fast_mac_drain
     - every MAC stalls while about 1,300 cells of express and preemptable frames queue, and
       then takes a beat in every cycle on both streams, faster than line rate: no design
       assertion fires, and every frame leaves whole and in flow order with the counters of
       the model (two seeds)

The scheduled traffic tests share ``dv/tests/ct_sched_common.svh``. A monitor on each
egress port (``dv/tb/ct_tb_tx_monitor.sv``) stamps the cycle in which every first beat
becomes valid, the first and last beats taken and every edge of ``hold_o`` with the block
time, which it derives from ``ptp_time_i`` as the design does. The scheduling model
(``dv/model/ct_model_sched.svh``) holds the timeline of every port as the design knew it
over time, and every first beat is checked against the start rule of the specification
with the block times of two and three cycles before it. Near an arm or a cancel the rule
passes if either the old or the new timeline allows the start. Each time step opens an
epoch of the timeline, and a block time is looked up in the epoch of its own cycle, so
the times repeated by a backward step are not confused. Where a test knows that a frame was
queued before its gate opened, it also checks that the frame starts within 2 cycles of the
opening. ``hold_o`` is compared with the model in every cycle of a range.

Every traffic test ends with the same checks: every frame predicted by the model has left
on the right port and stream in flow order and nothing else has, all 160 counters equal
the model's values or ranges, the counter invariants hold, and FREE_CELLS and the cell
monitor show every cell back on the free list.

Unit testbenches
----------------

``make test`` runs every ``dv/unit/<unit>/run.sh`` through ``dv/run_units.sh`` on fixed
seeds.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Unit
     - Testbench
     - What it checks
   * - rx
     - ``tb_ct_time``
     - the block time against an exact computation every cycle, second wraps, the 16 ns
       and 17 ns step boundary, steps in both directions, a step during a recomputation,
       reset during a recomputation
   * - rx
     - ``tb_ct_rx_port``
     - the fragment after reset, header walks of every kind against an independent parser,
       lengths around every limit, drop precedence, version binding, back-to-back minimum
       frames, buffer and admission limits, 3,000 random frames under random backpressure,
       resets in mid-traffic, and every cell write and chain against a buffer model
   * - lkp
     - ``tb_lkp``
     - commands on all four tables with every status code, views across flips and syncs,
       results changed in place in a full bucket, 1,024 random keys, filling to the first
       TST_FULL against a reference hash, relocation under saturated lookups, learning,
       moves, flush, learn queue overflow, aging, 12,000 random classifications against a
       model, random learning to the first refusal (at least 6,964 entries) with lookups of
       learned addresses while they move, relocations during an aging sweep and a FLUSH
       with every entry visited once (also on a table filled to its first refusal, checked
       by a read of every slot), an aging sweep, the sync and a FLUSH within the sweep
       bound and LOOKUPs within their wait bound under a learning flood on a full table, and INSERT then DELETE before a
       commit, the latency of every learn request against the engine bounds of the requests
       ahead of it, a scan by READ while learns move entries and after the queue drains,
       and an entry moved from row 2,040 to row 3 aged out no earlier than the lower aging
       bound
   * - buf
     - ``ct_buf_tb``
     - buffer and queue manager together against a model: cell data and read latency,
       admission per copy, queue order and head caches, reference counts, buffer
       exhaustion, a sweep that takes and returns all 4,096 cells, every cell freed once,
       and the shared FIFO at depths 3, 5 and 6 against a queue model
   * - tx
     - ``tb_tx_port``
     - every edit combination at lengths 14 to 2,048 against a reference editor, ``tkeep``
       and zero padding, no gap within a frame, order per stream, strict priority, class
       order across a preemption change, completions, reset in mid-traffic, and a backlog
       drained by MACs that take a beat in every cycle while reads are shared with 2 to 6
       other contexts, where a gap is accepted only after an urgent read that waited 4
       cycles or more (``fast_drain``)
   * - tx
     - ``tb_scheduler``
     - strict priority per stream, the wait of a class that changes stream, the
       guard-band compare at the close time, a shaped class skipped for a lower one until
       its credit is back at zero, against the credit rules
   * - tx
     - ``tb_cbs``
     - the credit of both shapers of a port compared every cycle with a reference of the
       credit rules over random gates, queues, selections, lengths, speeds and time steps,
       the rate of a backlogged class at three speeds against ``W * P / I``, its period
       over 800 to 1,000 frames at 10G and 2.5G against ``W * P / I`` within 195 ps a frame
       in exact integers, one case at 8.1 Gb/s with frames chosen inside the window of the
       one before (``test_period``), the burst
       after the credit reaches the high limit, and new slopes, limits and speeds committed
       under load while a charge is in the pipeline, compared every cycle around the flip
       (``flip``)
   * - tx
     - ``tb_gcl_engine``
     - the list engine against an independent timeline model: gate states and segments,
       commits with stretch and cut, a late arm, an unwritten list running on, cancel
       before and after the join and past the normal end of a stretched cycle
       (``cancel_join``), hold and release with advances, forward, backward and repeated
       time steps with the hold and the resume in phase (``step``), commits pending across
       a step and short held segments (``step_commit``), a cancel inside the hold of a
       step (``step_cancel``), a step while the list check runs, in its last cycles and
       before a refusal, with the close of the held state required from the sixth cycle
       after the step (``step_check``), and lists of 128 ns segments with classes open in runs of 1
       to 256 entries, whose close time is checked every cycle against an independent
       computation
   * - tx
     - ``tb_gcl_tables``
     - TBL_GCL reads and writes in both banks, the clear after reset, the sync copy and
       the written flags, and the list check at ARM: run values and refusals against a plain
       forward walk of the segments, lists of 1 and 256 entries, entries past the cycle end,
       saturation, a CANCEL at four points and READ during a check
   * - tx
     - ``tb_tx_port`` (gates, openings, never_fits, window)
     - every start checked against the gate and the guard band, a frame started exactly
       2 cycles after each of 80 gate openings, discards at the queue head and from an
       egress context against the longest window and the maximum SDU, and the longest
       window of random lists against a computation from their entries, after the flip,
       after a time step and after a cancelled commit
   * - psfp
     - ``tb_psfp`` (meter)
     - the meters against an independent model at green, yellow and red boundaries,
       color aware and color blind, coupling, mark all red, back-to-back frames of one
       meter, buckets reset for written meters at a commit
   * - psfp
     - ``tb_psfp`` (gate)
     - stream gate states at query times near transitions against a schedule model,
       commits with stretch, cut and a late arm, a gate moved in the same commit as its
       new list, cancels after a stretch and before a cut, forward, backward and repeated
       time steps with the resume in phase, a commit flipping next to a step, and the
       resume of 256 lists against its bound
   * - frer
     - ``tb_frer``
     - recovery against an independent model: vector and match, history 1 and 32, loss,
       duplication and reorder, rollover during a reset timeout, back-to-back frames of
       one stream, a timer visit meeting a frame, latent error, a frame in flight across a
       commit, late copies, the out-of-order count of frames ahead by 1, 2 and ``H - 1``,
       behind, duplicated and beyond the history across the wrap (``skip_ahead``), and the
       at-most-once invariant on every frame
   * - cfg
     - ``tb_ct_cfg``
     - reset and ``pready_o``, every register and ``pslverr_o`` rule, the TIME latch,
       interrupts, the table command path, effective times future and past against an
       independent computation, the exact flip cycle, sync after the old version drains,
       arm error, cancel, locking, time steps, the list check handshake, refusals by the
       list check and by the advance bound with their status bits and interrupt
   * - cfg
     - ``tb_ct_stats``
     - simultaneous events on every counter source against an exact model, the
       per-class counters, wrap, read latency
   * - cfg
     - ``tb_ct_regs_h``
     - ``sw/ct_regs.h`` against the RTL and ``ct_pkg``: addresses, resets, masks, access
       types, enums and entry field offsets
   * - model
     - ``ct_model_selftest``
     - the reference model against hand-computed frames and counters
   * - model
     - ``ct_model_sched_selftest``
     - the scheduling model against hand-computed timelines: segments, cut and stretched
       cycles, the decision point, hold advances, the guard band, time steps and the
       credit-based shaper

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Where it is checked
   * - every cell is freed exactly once
     - the cell monitor of the top-level testbench, the model of ``ct_buf_tb``, and a
       simulation-only shadow of the free list in the buffer
   * - a frame is freed within 19 ready cycles of the free side after its last copy
       completes or its drop
     - the release proof of ``make formal`` at 8 cells, and ``a_free_bound``, which is
       bound into the release unit of ``ct_buf_tb``
   * - frames in equal frames out plus drops counted by reason
     - the counter check at the end of every top-level traffic test (RX_FRAMES against
       RX_PASSED plus drops, TX_ENQUEUED against TX_EXPRESS plus TX_PREEMPT, and every
       counter against the model)
   * - recovery passes each sequence number at most once within its history
     - a check of every output frame of a recovering stream in every test that has one,
       and rcvy_history_once, and every frame of ``tb_frer``

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 36 32 32

   * - Target
     - Test
     - Command
   * - 1, no loss at full load, 64 and 1,518 bytes, 20,000 frames a port
     - target_load_64, target_load_1518 (``dv/tests/targets.list``)
     - ``make target-load`` (outside per-landing CI)
   * - 2, at most 40 cycles last byte in to first byte out
     - dr6_latency_aligned
     - ``make test``
   * - 3, scheduled frame starts within 2 cycles of its gate opening
     - gcl_gate_open_start, 60 list cycles (``dv/tests/targets.list``)
     - ``make target-gate`` (outside per-landing CI)
   * - 4, 200 random commits under full load
     - commit_random_load, commit_random_all (``dv/tests/targets.list``)
     - ``make target-commit`` (outside per-landing CI)

Coverage
--------

``make test COVERAGE=1`` builds every testbench with Verilator line and cover point counters,
and every run writes its own data file into a ``cov`` folder of its build folder. ``make coverage`` merges the files of the last ``make test``
with ``verilator_coverage`` and counts lines and branches over ``rtl/`` only. A line is hit when
one of the points on it is hit, and each arm of an ``if``, a ``case`` or a conditional operator
is one branch. The testbench files are built without line points. The target prints a table per
file and every cover point with its count. It fails when lines or branches of the whole design
fall below 90%, or when a cover point is never hit. The merged data, an LCOV file, the annotated
sources and the list of lines missed are written to ``build/coverage``.

Exclusions are listed in ``dv/coverage/exclusions.txt`` with their reasons. A row names its
line by the text of the line rather than its number, so the row follows the code when lines
move. The text must be found on exactly one line of the file, and a default arm whose text
repeats is named by the arm above it. A row that finds no line, more than one line, or no
coverage point fails ``make coverage``. Only code that cannot be reached in any simulation, or
that belongs to a build CI does not simulate, is excluded.

Cover points
~~~~~~~~~~~~

Cover points in the RTL use ``CT_COVER`` at the end of their module. Points that need the
history of a stream, more than one unit, or a drop seen in the whole switch rather than in a
unit testbench are in ``dv/tb/ct_tb_cover.sv``, which is bound into the top-level testbench.

.. list-table::
   :header-rows: 1
   :widths: 26 18 32 24

   * - Cover point
     - Module
     - Case
     - Test
   * - c_commit_future
     - ct_commit
     - commit armed with a future time
     - tb_ct_cfg, every top-level test that commits
   * - c_commit_past
     - ct_commit
     - commit armed with a past time, rolled by COMMIT_CYCLE
     - tb_ct_cfg, gcl_past_commit_extension
   * - c_commit_past_no_cycle
     - ct_commit
     - past time with COMMIT_CYCLE zero, arm error
     - tb_ct_cfg
   * - c_cancel_armed
     - ct_commit
     - cancel while the commit waits for its time
     - tb_ct_cfg
   * - c_step_while_armed
     - ct_commit
     - time step while a commit is armed
     - tb_ct_cfg
   * - c_drain_wait
     - ct_commit
     - sync waits for frames of the old version
     - tb_ct_cfg, stream_gate_move_commit
   * - c_past_commit_stretch
     - ct_tb_cover
     - past commit, old cycle stretched by the cycle time extension
     - gcl_past_commit_extension
   * - c_past_commit_cut
     - ct_tb_cover
     - past commit, old cycle cut at the effective time
     - gcl_past_commit_extension, commit_random_all
   * - c_stretch
     - ct_gcl_engine
     - last old cycle stretched to the effective time
     - tb_gcl_engine commit
   * - c_commit_cut
     - ct_gcl_engine
     - last old cycle cut at the effective time
     - tb_gcl_engine commit
   * - c_capture_cut
     - ct_gcl_engine
     - effective time known after the segments past it were built
     - tb_gcl_engine commit, gcl_past_commit_extension
   * - c_cancel_before_join
     - ct_gcl_engine
     - cancel before the list has joined its new list
     - tb_gcl_engine cancel
   * - c_cancel_after_join
     - ct_gcl_engine
     - cancel after the list has joined its new list
     - tb_gcl_engine cancel
   * - c_step_armed
     - ct_gcl_engine
     - time step while a commit of a written list is armed
     - tb_gcl_engine step
   * - c_step_in_check
     - ct_gcl_engine
     - time step while the list check of an armed commit runs
     - tb_gcl_engine step_check
   * - c_check_ends_stale
     - ct_gcl_engine
     - a list check that ends while the effective time is not yet counted again after a step
     - tb_gcl_engine step_check
   * - c_hold_express_open
     - ct_tx_port
     - ``hold_o`` asserted with a preemptable frame in flight as an express gate opens
     - gcl_hold_express_open
   * - c_both_streams
     - ct_tx_port
     - express and preemptable streams of one port valid at once
     - reset_mid_traffic, tx_two_contexts, tb_tx_port
   * - c_multicast_one_full
     - ct_queue_mgr
     - one copy refused by its full queue while another copy is admitted
     - multicast_one_full
   * - c_head_discard
     - ct_queue_mgr
     - a frame discarded at a queue head
     - gcl_commit_long_head
   * - c_gate_move_commit
     - ct_tb_cover
     - a stream moved to a gate whose parameters change in the same commit
     - stream_gate_move_commit
   * - c_drop_aborted
     - ct_tb_cover
     - drop reason DROP_ABORTED
     - drop_reasons_balance
   * - c_drop_mac_error
     - ct_tb_cover
     - drop reason DROP_MAC_ERROR
     - drop_reasons_balance
   * - c_drop_length
     - ct_tb_cover
     - drop reason DROP_LENGTH
     - drop_reasons_balance
   * - c_drop_no_buffer
     - ct_tb_cover
     - drop reason DROP_NO_BUFFER
     - drop_reasons_balance
   * - c_drop_vlan_filter
     - ct_tb_cover
     - drop reason DROP_VLAN_FILTER
     - drop_reasons_balance
   * - c_drop_no_dest
     - ct_tb_cover
     - drop reason DROP_NO_DEST
     - drop_reasons_balance
   * - c_drop_sdu
     - ct_tb_cover
     - drop reason DROP_SDU
     - drop_reasons_balance
   * - c_drop_gate_closed
     - ct_tb_cover
     - drop reason DROP_GATE_CLOSED
     - drop_reasons_balance
   * - c_drop_meter_red
     - ct_tb_cover
     - drop reason DROP_METER_RED
     - drop_reasons_balance
   * - c_drop_seq_discard
     - ct_tb_cover
     - drop reason DROP_SEQ_DISCARD
     - drop_reasons_balance
   * - c_drop_queue_full
     - ct_tb_cover
     - drop reason DROP_QUEUE_FULL
     - drop_reasons_balance
   * - c_drop_overrun
     - ct_tb_cover
     - drop reason DROP_OVERRUN
     - cbs_max_sdu, drop_reasons_balance
   * - c_meter_green_blind
     - ct_meter
     - green, color blind
     - tb_psfp meter, meter_conformance
   * - c_meter_yellow_blind
     - ct_meter
     - yellow, color blind
     - tb_psfp meter, meter_conformance
   * - c_meter_red_blind
     - ct_meter
     - red, color blind
     - tb_psfp meter, meter_conformance
   * - c_meter_green_aware
     - ct_meter
     - green, color aware
     - tb_psfp meter, meter_conformance
   * - c_meter_yellow_aware
     - ct_meter
     - yellow, color aware
     - tb_psfp meter, meter_conformance
   * - c_meter_red_aware
     - ct_meter
     - red, color aware
     - tb_psfp meter, meter_conformance
   * - c_meter_red
     - ct_decide
     - a red meter result reported
     - meter_conformance
   * - c_vector_pass
     - ct_rcvy_step
     - vector recovery passes a frame
     - tb_frer random
   * - c_vector_discard
     - ct_rcvy_step
     - vector recovery discards a frame
     - tb_frer random
   * - c_match_pass
     - ct_rcvy_step
     - match recovery passes a frame
     - tb_frer random
   * - c_match_discard
     - ct_rcvy_step
     - match recovery discards a frame
     - tb_frer random
   * - c_rcvy_rollover_timeout
     - ct_rcvy_step
     - number wraps from 65,535 to 0 while the reset timer runs
     - tb_frer rollover, rcvy_seq_rollover_timeout
   * - c_rcvy_reset_timeout
     - ct_rcvy_step
     - reset timeout returns a stream to TakeAny
     - tb_frer rollover, rcvy_seq_rollover_timeout
   * - c_forward_state
     - ct_rcvy
     - back-to-back frames of one stream, state forwarded
     - tb_frer back_to_back
   * - c_reset_over_forward
     - ct_rcvy
     - a reset meets a forwarded state
     - tb_frer reset_over_forward
   * - c_sweep_meets_frame
     - ct_rcvy
     - a timer visit meets a frame of its stream
     - tb_frer timer
   * - c_counter_read_starved
     - ct_rcvy
     - a counter read waits for a gap in frames
     - tb_frer random
   * - c_tick_during_round
     - ct_rcvy
     - a timer tick during a sweep round
     - tb_frer random
   * - c_op_stall
     - ct_decide
     - the decision stalls for a recovery operation
     - rcvy_two_paths_line_rate, tb_frer random
   * - c_blocked_stream
     - ct_decide
     - a frame of a stream blocked as oversize
     - drop_reasons_balance, tb_frer random
   * - c_double_tag_rtag
     - ct_rx_parser
     - double tag with an R-TAG
     - tb_ct_rx_port
   * - c_ipv4_ports
     - ct_rx_parser
     - IPv4 with UDP or TCP ports
     - tb_ct_rx_port
   * - c_ipv6_ports
     - ct_rx_parser
     - IPv6 with UDP or TCP ports
     - tb_ct_rx_port
   * - c_ports_split
     - ct_rx_parser
     - ports split over two beats
     - tb_ct_rx_port
   * - c_ip_at_end
     - ct_rx_parser
     - IP header complete only in the last beat
     - tb_ct_rx_port
   * - c_refused
     - ct_rx_port
     - a frame refused by admission
     - tb_ct_rx_port
   * - c_end_fifo_busy
     - ct_rx_port
     - end FIFO more than half full
     - tb_ct_rx_port
   * - c_staging_full
     - ct_rx_cells
     - cell staging full
     - tb_ct_rx_port
   * - c_no_cell
     - ct_rx_cells
     - no free cell for a new cell
     - tb_ct_rx_port
   * - c_cut
     - ct_rx_cells
     - frame cut at the length limit
     - tb_ct_rx_port
   * - c_last_marked
     - ct_rx_cells
     - last cell marked after the frame end
     - tb_ct_rx_port
   * - c_last_counted
     - ct_rx_cells
     - last cell counted after the frame end
     - tb_ct_rx_port
   * - c_two_queued
     - ct_rx_cells
     - two staged cells queued
     - tb_ct_rx_port
   * - c_staged_write_refused
     - ct_cfg
     - staged write refused while a commit is locked
     - tb_ct_cfg, apb_errors
   * - c_second_arm_refused
     - ct_cfg
     - second arm refused
     - tb_ct_cfg, apb_errors
   * - c_table_write_locked
     - ct_cfg
     - table write completes while locked
     - tb_ct_cfg
   * - c_access_after_reset_wait
     - ct_cfg
     - access right after a wait state
     - tb_ct_cfg

Planned tests
-------------

These tests wait for features that are not built yet, or cover rules that the
specification already gives for them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - commit_random_load
     - 200 random commits under full load, each effective in its cycle on every port, no
       loss or duplication on unchanged streams (target 4)
   * - rcvy_commit_in_flight
     - a frame of a changed stream in flight across the commit uses the old recovery
       state, and new-version frames start from reset (DR-16)
   * - commit_edit_binding
     - a queued frame keeps the tagging of its first-byte version when a commit changes
       its port's untagged set (DR-7)
   * - gcl_gate_open_start
     - a scheduled frame starts within 2 cycles of its gate opening, and none runs past
       its gate's close (target 3)
   * - gcl_guard_band_long_open
     - a class open across many short entries sends a frame longer than any one entry
       (DR-1)
   * - gcl_commit_guard_band
     - a frame that would run into a new list's closed window is held back (DR-2)
   * - gcl_past_commit_extension
     - a commit whose base time is past, with cycle-time extension, including a decision
       point that has already passed (DR-8)
   * - gcl_commit_hold_release
     - ``hold_o`` takes the new list's first-entry value at the effective time (DR-9)
   * - gcl_hold_express_open
     - hold asserted mid-frame as an express gate opens
   * - rcvy_back_to_back_ports
     - two copies of one sequence number from two ports start in consecutive cycles, and
       only one passes (recovery pipeline forwarding)
   * - rcvy_reset_over_forward
     - a frame that takes a changed stream's reset ignores the result forwarded from the
       frame before it
   * - rcvy_late_copy_alias
     - a copy that arrives more than 2^16 minus the history length frames behind its twin
       is outside the path-delay limit of the specification and may pass again
   * - rcvy_latent_test_reset
     - a latent-error test that takes a pending reset writes the reset state back
   * - meter_back_to_back
     - two frames of one stream on two ports hit one meter in consecutive cycles (DR-12)
   * - stream_gate_short_intervals
     - the gate state at the first byte is used when several transitions pass during a
       long frame (DR-13)
   * - stream_gate_move_commit
     - a stream moved to another gate in the same commit as that gate's new schedule
   * - rcvy_seq_rollover_timeout
     - 16-bit sequence rollover during a reset timeout
   * - rcvy_history_once
     - recovery passes each sequence number at most once within its history
   * - gcl_commit_unchanged_list
     - a list not written in a commit keeps its entry, cycle start and remaining time
       across the flip (DR-17)
   * - gcl_late_start
     - a prefetched frame whose start is delayed by a busy line or hold is checked again
       and cancelled if it no longer fits (DR-18)
   * - gcl_time_step_forward, gcl_time_step_backward
     - a time step holds every list's state for 4,096 ns and resumes it in its own phase
       (DR-19)
   * - gcl_cancel_in_phase, stream_gate_cancel_in_phase
     - a CANCEL leaves every port list and stream gate on its old list in its old phase
   * - stream_gate_time_step
     - a time step holds every stream gate's state for 16 us and resumes it on its own
       boundaries

Sequence recovery is model-checked before its RTL is written. The two Murphi models (the
protocol, and the recovery pipeline cycle by cycle) are in ``model`` and run with
``model/run.sh``, outside CI. What they check, what they leave out and the counterexamples
behind the three recovery tests above are in the recovery model document.
