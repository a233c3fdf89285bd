Design review
=============

The architecture was reviewed before design work by working concrete cases through it:
operations that meet on the same state, full queues, errors, resets and commits in
mid-operation, and the budgets. Each finding below gives the failing case, its severity,
the fix now in the design or the specification, and the test or run that covers it.
Top-level tests are in ``dv/tests`` and unit testbenches in ``dv/unit``. Findings DR-15 to
DR-19 concern schedules and recovery state across a commit. Findings DR-24 to DR-34 come
from a later review of the relocation of learned entries (DR-20), a change made after the
plan's review, by a reviewer who read only the specification. Findings DR-35 to DR-50
come from the same kind of review of the rules for a CANCEL and a time step, which keep
every port list and stream gate in its own phase, and of the discard of frames that fit no
window. Findings DR-51 to DR-53 come from a code review of the landed scheduler, list
engines and shapers. DR-54 comes from a later code review of the guard band, and DR-55 to
DR-64 from a review, by a reader of the specification alone, of the exact close, the
unbounded longest window, the advance bound and the list check that fixed it. Unit testbench
cases are named after the testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 8 34 32 20

   * - ID
     - Severity
     - Failing case
     - Fix
     - Coverage
   * - DR-1
     - high
     - A 1G port runs a 100 us cycle of twenty 5 us entries with class 0 open in all of
       them. A 1,514-byte frame (12.3 us) never fits a guard band that only looks at the
       current and next entry, so class 0 never sends.
     - The time to the class gate's next close is searched across entries, wrapping over
       the cycle, up to the longest frame time at the port speed. The close is now exact
       over any number of entries (see DR-54).
     - gcl_guard_band_long_open
   * - DR-2
     - high
     - The old list keeps every gate open and the new first entry opens only class 7. A
       class 0 frame of 1,518 bytes chosen 1 us before the effective time runs 74 cycles
       into the new list.
     - While a commit is pending, the effective time counts as a close for every class
       the new list does not keep open, and the new entries follow in the look-ahead.
     - gcl_commit_guard_band
   * - DR-3
     - high
     - A preemptable frame is held mid-frame and the express frame picked for an opening
       gate waits behind it in a single egress context.
     - Two complete egress contexts per port, one per stream, each with its own reader,
       staging, editor and output register.
     - tx_two_contexts, gcl_hold_express_open
   * - DR-4
     - high
     - With one hash, 1,024 varied keys overflow about 5% of the four-way buckets, so
       inserts fail from about 400 streams, and an IPv6 key in two ways halves that.
     - A hash per way gives four candidate slots, a versioned stash of 8 takes overflow,
       and each slot holds a full IPv6 key. The specification states the guaranteed
       capacity.
     - dr4_sid_capacity
   * - DR-5
     - medium
     - A bucket with four live keys has no spare slot to stage a new result for one of
       them, so that change can never be committed.
     - Results sit in a double-banked array indexed by slot, and changing a result is an
       in-place admin write. Static forwarding results work the same way.
     - dr5_result_in_place
   * - DR-6
     - high
     - An IPv6/UDP frame whose header ends in its last beat, with the other seven ports
       finishing together, needs 50 to 70 cycles from last byte in to first byte out
       once classification and arbitration waits are counted.
     - Keys go to lookup as soon as their fields are in, and every arbiter serves by
       deadline (10G first). The walk including classification is about 30 cycles.
     - dr6_latency_aligned
   * - DR-7
     - medium
     - A frame decided untagged is queued and a commit then changes the port's tagging,
       so it leaves with stale bytes or a stored length 4 bytes short. A class that turns
       express while its frame is held on the preemptable stream lets the next frame of
       the flow overtake it.
     - Every byte edit binds at the first byte in. A class that changes stream waits until
       its frame in progress on the old stream has ended.
     - dv/unit/tx (class order across a preemption change); commit_edit_binding,
       commit_under_traffic, dr7_gate_edit_binding
   * - DR-8
     - high
     - A past commit time lands on a boundary 16 cycles away, too close for the
       remainder, the egress lead and the gate engine, and the stretch decision may
       already have passed.
     - No effective time is earlier than now plus a lead of 4,000 ns. Earlier times roll
       to the first boundary at or after it. The stretch or cut is decided at each old
       cycle start on the look-ahead timeline, and a cycle whose decision point has
       passed is cut.
     - gcl_past_commit_extension
   * - DR-9
     - high
     - A commit lands inside a set-and-hold window and the new list has no release, so
       ``hold_o`` stays asserted and the preemptable queues fill.
     - At the effective time ``hold_o`` takes the new list's first-entry value, and the
       advanced edges are computed on the merged timeline.
     - gcl_commit_hold_release
   * - DR-10
     - high
     - On ingress the MAC is mid-frame when ``tready`` rises and the tail is parsed as a
       new frame. On egress a frame cut without ``tlast`` is continued by the next frame
       after reset and gets a good FCS.
     - ``ready_o`` at the top level, whose fall makes the MAC abort its open frame. Front
       ends discard beats up to the first ``tlast`` after initialization and count them
       as aborted.
     - reset_mid_traffic
   * - DR-11
     - high
     - Two 10G ports flood minimum broadcast frames with one 1G queue full. A shared
       descriptor pool sees about 1.4 accesses a cycle on one single-port RAM, and its
       backlog drops frames for ports that are not full.
     - No descriptor pool. Queues link frames by head cell through one next-frame RAM per
       egress port, so a multicast enqueue writes every destination's RAM in one cycle.
     - multicast_one_full
   * - DR-12
     - medium
     - Two frames of one stream on two ports hit one meter in consecutive cycles, and the
       coupled bucket update is five or six dependent 32-bit steps, about 6 ns.
     - The update is pipelined, and the updated buckets are forwarded between stages, so two
       frames of one meter in consecutive cycles are metered one after the other and the
       decision pipeline never waits.
     - meter_back_to_back, and the meter unit testbench (back-to-back frames of one meter)
   * - DR-13
     - medium
     - A stream gate read at frame end misses the state at the first byte when three
       transitions of 4 us pass during a 1,518-byte frame on a 1G port.
     - The gate is evaluated in the lookup stage at the first-byte time and its result is
       carried with the frame.
     - stream_gate_short_intervals
   * - DR-14
     - medium
     - The full-load target with 1,518-byte frames is about 79 million cycles, well past
       a 10-minute test budget.
     - Loads run as parallel make jobs from preloaded frame arrays, and the simulation rate
       is measured first. The run has its own make target outside per-landing CI.
     - make target-load
   * - DR-15
     - high
     - A long frame queued before a commit reaches the head of its class queue, and the
       new schedule's window for that class is shorter than the frame. The maximum SDU was
       checked only at enqueue, so the frame never fits and blocks the class.
     - Each queue head is checked against the maximum SDU in force when it becomes head
       and after every flip. A frame too long is discarded, freed and counted as
       DROP_OVERRUN. A frame at a queue head or in an egress context whose wire time and
       guard margin exceed the longest window of its class in the list in force is
       discarded the same way, so neither blocks its class.
     - gcl_commit_long_head and gcl_context_never_fits, the discard rounds of the tx
       scheduler testbench, tx ``never_fits`` and the discarded heads of the buf testbench.
       cbs_max_sdu covers the check at admission.
   * - DR-16
     - high
     - A frame of a changed stream is in flight across the commit. The recovery reset is
       used up by it, so the new-version frames start from a stale state.
     - A changed stream keeps separate old and new recovery states until its old-version
       frames have drained. The frame's recorded version selects the state, and the new
       one starts from reset.
     - rcvy_commit_in_flight, and commit_in_flight of the recovery unit testbench
   * - DR-17
     - medium
     - A commit that changes only one port's list restarts the unchanged schedules of
       every other port at the effective time.
     - Each list has a written flag. Only written lists start at the effective time, and
       an unwritten list carries its current entry, cycle start and remaining time across
       the flip.
     - gcl_commit_unchanged_list
   * - DR-18
     - high
     - The guard band passes when a frame is selected, but the frame starts later (line
       busy or hold asserted) and runs past its gate's close.
     - A prefetched frame stays at its queue head. ``tvalid`` rises only when the line is
       free, hold permits it and a fresh gate and remaining-time check passes. Otherwise
       the prefetch is cancelled.
     - gcl_late_start
   * - DR-19
     - medium
     - The time source jumps forward by up to one second without a step being seen, so the
       schedules run on from stale state.
     - Any forward advance of more than 16 ns in one cycle, normal advance plus servo
       correction, is a time step. No schedule restarts. A port's list holds its state for
       4,096 ns and a stream gate for 16,000 ns, and each then resumes on its own
       boundaries at the entry in force at the new time.
     - step detection by ``tb_ct_time`` (16 ns normal, 17 ns a step), resume by
       gcl_time_step_forward, gcl_time_step_backward and the ``tb_gcl_engine`` cases step
       and step_commit
   * - DR-20
     - high
     - Random source addresses are learned under traffic. Neither learning nor INSERT
       moves a resident key, so the first learn fails at about 2,700 to 3,400 entries, a
       third of the 8,192 slots, and frames to the refused addresses flood.
     - The learning engine relocates a resident key to a free slot among its own other
       candidates, so that the first refusal of random learning comes at no less than 85%
       of the slots (6,964 entries). Lookups must find a moved key throughout.
     - learn_relocation, and the lookup unit testbench
   * - DR-21
     - medium
     - Reset in mid-traffic had no passing top-level test. After the reset the tables are
       empty and the traffic kept in the MAC queues floods into 1G ports above their line
       rate, so the test failed on queue-full drops and showed nothing about reset.
     - The test sends unicast between ports of equal speed at line rate, stops refilling
       when ``ready_o`` rises and allows no loss. Resets also land while a commit is armed,
       while it syncs and while a table command runs.
     - reset_mid_traffic
   * - DR-22
     - high
     - No top-level test commits while frames flow. A frame whose first byte precedes the
       flip but whose decision follows it, or a sync that starts while such a frame is
       still deciding, would be edited by the wrong version unnoticed.
     - Commits under full load on all eight ports check every copy against the version of
       its first byte. Frames straddle the flip on every port, and a frame from a
       100 Mb/s MAC that outlasts the sync checks that the commit completes only after it.
     - commit_under_traffic (three seeds), commit_edit_binding
   * - DR-23
     - medium
     - scapy frames and tshark decoding checked only the reference model, so the switch's
       egress bytes were never parsed by an independent decoder.
     - scapy pcaps with frames of every stream identification method are fed into the
       receive ports, every egress stream is written to a pcap, and tshark's decode of
       every header field is compared with the model's prediction.
     - pcap_tshark
   * - DR-24
     - high
     - A FLUSH of port 3 has its next row at 100 when a learn moves a port 3 entry from
       row 110 to row 105. If the sweep passes row 105 before the move is written, the
       entry survives the FLUSH, and under aging it misses a sweep. The specification did
       not say when the sweep's next row is taken, nor which pointer rules when two
       sweeps are due.
     - The engine serves one request at a time, so the next row stays fixed while a chain
       moves and no sweep write meets a chain write. An entry the sweep acts on (every
       learned entry for aging, an entry of a flushed port for FLUSH) never crosses the
       next row. One sweep runs at a time, FLUSH first, then the sync, then aging. The
       specification states this, and two assertions check the first two rules.
     - ``tb_lkp`` cases ``test_flush_chain`` (no entry of the flushed port left in a read
       of every slot, every other entry kept) and ``test_age_chain`` (one sweep removes
       exactly the entries at age 0 and takes every other one down once), seeds 1 to 3
   * - DR-25
     - high
     - With the table full and a new address at the worst-case rate, the learn queue never
       empties and every request walks up to 32 steps, so the aging sweep and the sync
       could wait without bound, and the aging bounds had no value.
     - A sweep that runs or waits takes the engine once learning has used 9 cycles since
       its last row, and a chain stops at 8 entries while a sweep runs or waits. A sweep
       ends within 656,734 cycles of falling due. Refreshes that find the queue full are
       still dropped, as the specification and the known issues say.
     - ``tb_lkp`` case ``test_sweep_flood``: table full, a new address every cycle and
       lookups at full rate. On seeds 1 to 3 the aging sweep took 106,413 to 110,223
       cycles, the sync 120,349 to 120,421 and a FLUSH 122,160 to 122,436
   * - DR-26
     - medium
     - The 64-cycle learn latency fails for a learn that relocates 21 or more entries, no
       bound was given with relocating requests ahead, and 310 cycles was a measurement
       written as a limit.
     - The specification gives the engine time of every request (``22 + 33n`` cycles for
       a learn that relocates ``n`` entries), a learn latency of at most 8,800 cycles with
       seven requests ahead, and names the longest learn of ``tb_lkp`` as a measurement.
     - ``tb_lkp`` case ``test_learn_latency``: each request of 400 single learns past the
       first failure and of a learn flood, without and then with an aging sweep, is held to
       the engine bounds of the requests ahead of it and its own, plus 22 cycles for each
       sweep row served meanwhile, and to 8,800 cycles. On seeds 1 to 3 the longest single
       learn took 368 to 392 cycles and the longest request of the flood 1,782 to 1,968
       cycles, with up to eight requests ahead of one (the one in progress included).
       ``test_learn_full`` measures the longest learn up to the first failure (297 to 382
       cycles)
   * - DR-27
     - medium
     - A first failure at 85% cannot be guaranteed for random keys (a model of the search
       failed below 6,964 entries on 8 of 2,000 seeds), queue-full refusals count in
       LEARN_FAIL, and the specification said 6,963 entries where DR-20 said 6,964.
     - The specification guarantees any four keys and states 6,964 entries (85% rounded
       up, also in the testbench) as the check of ``tb_lkp`` on its seeds, with learns one
       at a time. It says that queue-full refusals can come earlier at one new address per
       frame. A separate count of queue-full refusals was not added.
     - ``tb_lkp`` case ``test_learn_full``, seeds 1 to 3 (first failure at 7,380 to 7,426 entries), and
       learn_relocation
   * - DR-28
     - medium
     - No entry could move across a running sweep's next row, so relocation mostly fails
       while a sweep runs, which is every aging period and after every commit.
     - The rule now binds only the entries a sweep acts on: learned entries during aging,
       entries of flushed ports during FLUSH, and none during the sync. No parity bit was
       added, so an aging sweep still costs relocation, and the specification gives the
       measured rate.
     - ``tb_lkp`` case ``test_age_chain`` measures it (24% to 25% of the learns made during an aging
       sweep of a table filled to its first failure failed, seeds 1 to 3). The sync and FLUSH
       cases are not covered
   * - DR-29
     - low
     - An entry refreshed just before a sweep reaches row 2,040 and then moved to row 3 is
       removed three periods less about 2,090 cycles after the refresh, below the stated
       three periods. A sweep slowed by load does the same.
     - The lower bound is now three periods less one sweep.
     - ``tb_lkp`` case ``test_age_lower_bound`` (seed 1): an entry refreshed 30 rows before
       the sweep reaches it in row 2,040, then moved to row 3 by relocation, ages out at the
       fourth visit, three periods less 1,987 cycles after the refresh, against the bound of
       three periods less 656,734 cycles (periods of 2,200 us)
   * - DR-30
     - medium
     - If every visit writes the age of each way, an aging sweep of an 85% full table needs
       at least 3,789 cycles, above the stated 2,500.
     - The age is kept in the slot, and a row of all four ways is read in one access and
       written in one. The specification gives 1 cycle for an unchanged row and 3 for a
       written one, 2,048 to 6,146 cycles on an idle lookup stage.
     - ``tb_lkp`` case ``test_age_chain``: two aging sweeps of a full table on an idle
       stage, each within 6,146 cycles (6,146 measured)
   * - DR-31
     - medium
     - A table command waits until the relocation ends, but nothing said it runs before
       the next queued learn, so under a learn flood it had no bound.
     - A command starts after at most the request in progress and one more (2,156 cycles),
       ahead of the rest of the learn queue and of sweep rows. A FLUSH waits for a running
       sweep and then has the sweep bound. The design already worked so, and the
       specification now says it.
     - ``tb_lkp`` case ``test_sweep_flood``: 40 LOOKUPs under the flood, each answered
       within the 2,156-cycle wait plus 14 cycles of its own (longest 89 to 218 cycles on
       seeds 1 to 3), and a FLUSH within the sweep bound. INSERT under a flood is not
       covered
   * - DR-32
     - low
     - Nothing said that refreshes and moves are applied by key. A refresh applied to a
       slot after a chain put another key there would renew the wrong entry.
     - The specification states that the engine reads the key's candidates when it takes
       a learn or refresh from the queue, as the design already did.
     - ``tb_lkp`` case ``test_age_chain`` (refreshes of entries that earlier relocations
       moved, each checked by its age after two sweeps)
   * - DR-33
     - low
     - A scan of the table by READ can miss or repeat a key that a learn moves during the
       scan.
     - No change to the design. The specification states it and how to scan exactly
       (learning disabled and the queue drained, or LOOKUP of each key).
     - ``tb_lkp`` case ``test_read_scan``: a READ of every slot while learns move entries
       returns only learned keys on their own ports in their own candidate slots (336 to
       409 keys missed and 428 to 493 read twice on seeds 1 to 3), LOOKUP finds every key
       while learns run, a burst of learns drains within 8,800 cycles of its last request
       (726 to 907 cycles), and a scan after it reads every key once
   * - DR-34
     - low
     - Whether a slot is free after INSERT and DELETE of one key before any commit, and
       whether a learn of that key reuses it, was not said.
     - The specification states both cases: a new key frees its slot at once and can be
       learned, and a learned key made static stays static in the operational view until
       the sync after the next commit.
     - ``tb_lkp`` case ``test_insert_delete``
   * - DR-35
     - high
     - A commit flips at ``E`` and a time step follows 2 us later, before the engine has
       visited the written gate. The gate showed states of its old list from ``E`` to
       ``R + 12,800`` ns, so a brake stream open in ``H`` and in the new list could be
       dropped for 30 us.
     - The resume walks a gate whose new list is live on that list from ``E``, and loads a
       group again when a flip meets it between load and walk. A gate the engine takes
       over inside the hold shows ``H`` until its next visit. After the flip only ``H`` or
       the new list's state is shown, ``H`` for at most 1,024 cycles past ``R``.
     - ``tb_psfp`` case ``test_gate_step_commit`` (flip 2 us before the step, flip in the
       first group's divide, flip after the resume). At the testbench's 3 ns a cycle the
       next visit comes before ``R``, so ``H`` past ``R`` is not reached
   * - DR-36
     - medium
     - ``cycle_time`` 100 us, ``cycle_ext`` 50 us, ``E`` at 330 us known at 150 us, and a
       step of 1 us at 305 us, so ``R`` is about 322 us. Two sentences disagreed on whether
       322 to 330 us is the stretched last entry, and the design left the stretch out of
       ``H`` as well.
     - The stretch ends at ``R``, and from ``R`` the cycle from 300 us runs until ``E`` cuts
       it. The resume and the query of a gate not yet resumed now apply the stretch to
       ``H``. The specification gives the example.
     - ``tb_psfp`` case ``test_gate_step_edges`` (step 2 us into a stretch, ``R`` 16 us
       before ``E``)
   * - DR-37
     - medium
     - With 50 us entries and ``R`` 100 ns before a boundary, the transition at ``R`` + 100 ns
       comes 100 ns after the one at ``R``. The general rule let it be reported up to
       11.9 us late, while the text claimed exact states from ``R``.
     - No change to the design, which fetches the transition after ``R`` at the first visit
       after the resume, before ``R``. The specification now says that the time from ``R``
       to that transition is not an interval for the limits.
     - ``tb_psfp`` case ``test_gate_step_edges`` (``R`` 100 ns before a boundary of 50 us
       entries)
   * - DR-38
     - low
     - After a backward step ``R`` can be before ``E0``. An unsigned remainder of the 64-bit
       difference ``R - E0`` gives the wrong phase unless ``cycle_time`` is a power of two.
     - No change to the design, which divides the magnitude of ``R - E0`` and, when ``R``
       is before ``E0``, takes ``cycle_time`` less a remainder that is not zero. The
       specification now says non-negative remainder.
     - ``tb_psfp`` cases ``test_gate_step`` (step back before the start of 64 lists) and
       ``test_gate_step_edges`` (``R`` 220 us before ``E0``), no cycle time a power of two
   * - DR-39
     - high
     - ``C`` = 10,000 ns, ``X`` = 3,000 ns, entry 0 opens class 7 for 5,000 ns and entry 1
       closes it, and ``T`` = ``S`` + 12,000 stretches the cycle. A CANCEL at ``S`` + 10,500
       held entry 1 until ``S`` + 14,596, although the old list opens class 7 from
       ``S`` + 10,000.
     - The stretch already shown is not undone, but the old list now resumes 1,536 ns after
       the CANCEL instead of 4,096 ns, which is as soon as the walk of the list allows. The
       specification states the case and its bound.
     - ``tb_gcl_engine`` case cancel_join (cancels past the old cycle's own end, modelled
       with the 1,536 ns lead, which the earlier design fails)
   * - DR-40
     - high
     - ``Ts`` = 100,000, ``R`` = 104,096, a pending ``T`` = 103,000 and a CANCEL at 102,900.
       The resume started again from the CANCEL, so the old list was held until 106,996.
     - A CANCEL inside the hold takes over the countdown to the step's ``R`` and resumes the
       old list there, whether or not the new list had been joined.
     - ``tb_gcl_engine`` case step_cancel (new: ``T`` inside the hold, CANCEL between the
       step and ``T``, which the earlier design fails)
   * - DR-41
     - high
     - ``T`` = 102,000 ends the hold of a step at 100,000 and opens class 7. A second step
       at 103,000 was said to hold the state of the first step, which closes class 7.
     - No change to the design, which holds the state shown at the second step once the
       held segment has ended. The specification now says so.
     - ``tb_gcl_engine`` case step_commit (a second step after every ``T`` inside the hold
       that leaves room before ``R``)
   * - DR-42
     - high
     - The longest window of each class was walked again whenever a list restarted on a
       step or a CANCEL. Lists no longer restart, so after a CANCEL of a joined list the
       walk never ended and no frame was discarded again, and a walk after a resume in mid
       cycle measured a cut first segment, so frames that fit were discarded.
     - The values of the list in force stay through a CANCEL and a step. Only a list that a
       commit brings in is walked, over one whole cycle from its first segment, and its
       values take effect at the flip. A walk cut by a resume waits for the next whole
       cycle.
     - tx ``window`` (random lists, each checked after its flip, after a step and after a
       joined commit is cancelled), gcl_context_never_fits, gcl_commit_long_head
   * - DR-43
     - high
     - 10G port, class 5 open in the held state, ``T`` = ``Ts`` + 500 and the new list's first
       segment closes class 5. The text let ``R`` count as the close, so a 1,000-byte frame
       checked 10 cycles after the step would end 366 ns after ``T``.
     - No change to the design. No class passes in the 5 cycles before ``T`` is known
       again, and then the window is cut at ``T``. The specification now says that the
       held segment ends at ``T`` in this case and that its end counts as a close.
     - ``tb_gcl_engine`` case step_commit (``T`` inside the hold, closes checked to be never
       later than the model's)
   * - DR-44
     - high
     - The gates and ``hold_o`` can keep their values for 8 cycles after a CANCEL, which
       moves an old-list boundary in that time by up to 25 ns, and a late ``hold_o`` edge
       had no bound.
     - No change to the design. The specification states the 8-cycle lateness of such
       boundaries and bounds late ``hold_o`` edges to 32 cycles after the CANCEL.
     - ``tb_gcl_engine`` case cancel_join, whose tolerance was cut from 16 to 8 cycles.
       Hold advances above 150 ns are not covered
   * - DR-45
     - medium
     - A step that passes ``T`` while COMMIT_EFF is still being computed cannot flip in
       the cycle of the step, as the text said.
     - The specification now says the flip comes when COMMIT_EFF is final if that is later,
       and that the list then resumes at ``Tf`` + 4,096 ns, as the design already did.
     - not covered: the unit testbench drives the flip itself, and no top-level test steps
       during the computation
   * - DR-46
     - medium
     - A commit armed after a step, with ``T`` inside the hold, was not described.
     - No change to the design, which cuts the hold at ``T`` once it is known, as for a
       commit pending across the step. The specification now says so.
     - not covered: the unit testbench arms every commit before its step
   * - DR-47
     - medium
     - The part of a resumed list from ``R`` to its next boundary, and a held segment
       ``[Ts, T)``, can be shorter than 128 ns, which the text did not support.
     - No change to the design. The specification exempts both and states when they are
       on time (an exact resume, ``T`` at least 16 cycles after the step).
     - ``tb_gcl_engine`` cases step and step_commit, the latter now with held segments of
       60 to 127 ns
   * - DR-48
     - medium
     - A set-gate-states segment that covers ``R`` could take its hold state from the list
       started at ``S`` or from the held segment.
     - No change to the design, which walks the list from ``S`` with hold state 0. The
       specification now names that reading.
     - ``tb_gcl_engine`` cases step and step_commit, whose model builds the list from ``S``
   * - DR-49
     - medium
     - A ``hold_o`` edge advanced by up to 640 ns (4,095 ns before the advance bound)
       cannot be met when it falls before the join of a new list or within 400 cycles after
       a step, and no lateness was stated.
     - No change to the design. The specification lets such edges come late, up to the
       join or up to 400 cycles after the step.
     - ``tb_gcl_engine`` cases hold and step_commit, with advances up to 150 ns. The
       latter accepts a late edge for 16 cycles after a step, which a ``T`` less than
       128 ns after the step needs. Larger advances are not covered
   * - DR-50
     - low
     - The text let close times and look-ahead gates "stay closed for 5 more cycles"
       without saying from when, or that the gates were closed before.
     - The specification now says that no class passes the guard band at the block time of
       the cycle of the step and, with a pending commit, of the 5 cycles after it.
     - not covered: the unit testbench skips the cycles after the step and accepts early
       closes during the resume
   * - DR-51
     - high
     - A CANCEL of an armed commit restarted every written port list as on a time step,
       with every gate closed up to the list's next boundary, and a time step closed every
       gate of a port for up to a whole cycle (1 ms in an automotive schedule). Stream gates
       held a stale state for up to 65 us after a step.
     - A CANCEL returns each written list to its old list as the engine had built it before
       the commit, so its boundaries do not move. A time step holds the gates and resumes
       each list in its own phase (see DR-19 and DR-35 to DR-50 for the limits).
     - gcl_cancel_in_phase, gcl_time_step_forward, gcl_time_step_backward,
       stream_gate_cancel_in_phase, stream_gate_time_step, and the ``tb_gcl_engine`` cases
       cancel_join, step, step_commit and step_cancel
   * - DR-52
     - high
     - A shaped frame chosen up to the egress lead before its gate opens on a 1G port had
       its send window run while the gate was still closed, so its class gained credit
       about 230 ns early and its next frame was chosen too soon (cbs_gate_frozen failed).
     - Following IEEE 802.1Q-2022, 8.6.8.2, neither credit nor send window changes while
       the class's gate is closed, so the window of a frame chosen ahead of its gate runs
       from the opening.
     - cbs_gate_frozen, cbs_credit_replay (the start of a frame chosen ahead of its gate
       predicted to the cycle) and ``tb_cbs``
   * - DR-53
     - medium
     - New shaper slopes and limits reached the credit rules of the 4 cycles before the
       flip, because each pipeline stage read the operational parameters when it ran.
     - A parameter version travels with each cycle's rules through the shaper pipeline, so
       the rules of a cycle use the parameters in force in that cycle, and the charge of a
       frame selected in the flip cycle uses the old ones.
     - ``tb_cbs`` case ``flip`` (300 commits of new slopes, limits and speeds under load,
       most with a charge in the pipeline, credit compared every cycle) and
       cbs_credit_replay (a commit that doubles the idle slope in mid window)
   * - DR-54
     - high
     - A 1G port runs sixteen 2 us entries (cycle 32 us), class 0 open in all of them and
       class 7 in every other one. The close of class 0 was taken over a window of four
       segments (8 us), so every 1,514-byte class 0 frame (12.3 us) fitted no window and was
       discarded as DROP_OVERRUN, although its gate never closes. ``hold_o`` took the hold
       state of the fourth segment when an advance reached past four short segments.
     - Every list entry is stored with the open run that follows it for each class, found
       by a check of every written list at ARM, so the close is the end of the open run
       across any number of segments, the cycle wrap and a pending commit (IEEE
       802.1Q-2022, 8.6.8.4). The longest window counts whole open runs. ``hold_o`` is exact
       for advances up to 640 ns over a window of eight segments, and a commit with a larger
       advance, a segment shorter than 128 ns or more than 12 entries in a row without a
       segment is refused.
     - gcl_guard_band_short_entries, gcl_longest_window_runs, gcl_guard_band_across_commit,
       gcl_hold_short_segments, gcl_commit_refused, ``tb_gcl_engine`` cases runs,
       runs_cancel, runs_step and hold_far (close, gates and ``hold_o`` compared every cycle
       with 128 ns segments and runs of 1 to 256 entries), ``tb_tx_port`` case long_run,
       ``tb_gcl_tables`` (run values and refusals against a forward walk)
   * - DR-55
     - high
     - A list that passes the check at ARM laid its entries past ``C`` out in a stretched
       cycle, so an accepted list could show 10 ns segments or 254 entries in a row without
       a segment.
     - The segment in force at ``S + C`` lasts until ``T`` in a stretched cycle and no later
       entry is laid out, as cycle-time extension in IEEE 802.1Q-2022, 8.6.9, extends the
       last entry. The check needs the nominal cycle only.
     - gcl_past_commit_extension (entries past ``C`` in a stretched cycle), ``tb_gcl_engine``
       case runs (stretched cycles)
   * - DR-56
     - high
     - A run across ``T``, through a stretch or through a held segment can be longer than
       ``L(c)``, so a frame that the discard rule calls "never fits" could start, and the
       outcome was a race between the start and the discard.
     - The start check and the look-ahead also require ``W + 16 <= L(c)`` while ``L(c)``
       applies, so a frame is discarded by the rule exactly when it can never start.
     - gcl_longest_window_runs, gcl_context_never_fits, gcl_commit_long_head
   * - DR-57
     - high
     - A forward step during the list check lets the block time reach ``T`` before the check
       or the join ends, and the port's state from ``T`` to the flip was not defined.
     - The flip waits for the check, the port shows its old list until the flip, and a flip
       that finds its list not joined holds the port from the flip for 4,096 ns and then
       resumes the new list in phase with ``P = T``.
     - not covered at the top level: no test steps the block time during a check; the
       ``tb_gcl_engine`` cases run commits whose check is still busy at the effective time
   * - DR-58
     - medium
     - "Pending" was undefined before ``T`` is known, and a CANCEL, a refusal or a step could
       leave a started frame running past a close.
     - A commit is pending from the cycle its effective time is known to the port (after its
       check) until the flip, and a start is judged on the timeline known at its check. A
       started frame runs past a close added later by at most its wire time.
     - gcl_guard_band_across_commit, gcl_cancel_in_phase
   * - DR-59
     - medium
     - Two sections disagreed on the hold state after an entry of zero duration.
     - An entry that forms no segment changes no state, the hold state included, in both
       sections.
     - ``tb_gcl_engine`` case runs (lists with entries of zero duration)
   * - DR-60
     - medium
     - The time the walk of ``L(c)`` takes was not given, so the 2 us discard bound could not
       be checked after a flip.
     - The walk measures the first cycle whose first segment is built after the join and
       ends when its last segment is built.
     - gcl_commit_long_head, ``tb_tx_port`` case window
   * - DR-61
     - low
     - A failed ARM did not clear stale refusal bits, and a list refusal read the same as an
       advance refusal.
     - Every ARM decision clears COMMIT_STATUS bits 3, 4, 5 and 15:8. Bit 4 gives a refusal of
       the list check and bit 5 one of the advance bound.
     - gcl_commit_refused, ``tb_ct_cfg``
   * - DR-62
     - low
     - A CANCEL at block time exactly ``S + C`` in a stretched cycle fell under no rule.
     - The third CANCEL rule covers "at or after ``S + C``".
     - not covered: no test places a CANCEL on that cycle
   * - DR-63
     - low
     - The claim that a start in a segment built 64 cycles earlier is never delayed failed in
       the 16 cycles after a join.
     - The claim now also needs 16 cycles after the last event.
     - ``tb_gcl_engine`` case runs (close compared every cycle, lag measured at 11 cycles)
   * - DR-64
     - low
     - After a CANCEL that comes before the old list diverges, no limit was given on early
       closes.
     - A close can be early for at most 48 cycles after such a CANCEL.
     - ``tb_gcl_engine`` case runs_cancel
