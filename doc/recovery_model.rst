Sequence recovery models
========================

Sequence recovery (IEEE 802.1CB, Frame Replication and Elimination for Reliability, clause 7.4.3, with the latent error detection of
clause 7.4.4) is checked in two Murphi models before its RTL is written. The protocol
model checks the recovery functions of one stream against a talker's ground truth. The
pipeline model checks the recovery state table as the decision pipeline reads and writes
it, cycle by cycle, against the same functions applied one operation at a time. Both are
checked by rumur, and ``bash model/run.sh BUILD_DIR`` builds and runs every
configuration listed below. The script exits non-zero when a model that must pass
reports an error or a deadlock, or when a configuration that must fail does not produce
its counterexample.

Protocol model
--------------

The talker sends every frame on two member streams. A copy travels on the wire, enters
the switch (where its first byte binds the configuration version then in service) and
reaches the recovery decision. The network can lose or duplicate a copy on the wire, and
copies are delivered in any order within a bounded skew. The recovery state runs either
the vector recovery algorithm or the match recovery algorithm. A reset timeout returns
the state to TakeAny. A commit flips the version and marks the stream as changed (its
recovery state is reset) or unchanged (its state is kept).

The design's commit rule is modelled with one recovery state per version. Frames of the
old version are decided against the old state, and frames of the new version of a
changed stream against a fresh state. The constant ``NAIVE_COMMIT`` replaces this with a
single state and a reset flag that the next decision takes, whatever the version of its
frame.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Constant
     - Value and meaning
   * - ``SEQ_SPACE``
     - 16, sequence numbers are 4 bits wide and compared with the half-range rule of the
       16-bit field (a difference of 8 or more is negative)
   * - ``HIST_LEN``
     - 4, history length of the vector algorithm
   * - ``MAX_AGE``
     - 2, a copy is at most two frames older than the talker's newest frame
   * - ``SLOTS``
     - 4, copies in flight at once, duplicates included
   * - ``USE_VECTOR``
     - vector algorithm if true, match algorithm if false
   * - ``NAIVE_COMMIT``
     - single state with a reset flag instead of a state per version

The properties are:

- A frame passes at most once under one recovery state. The ground truth records, per
  state, which of the frames still in flight have passed.
- The first frame decided against a state that a commit has reset finds it in TakeAny.
- From every reachable state, a state is reachable in which the recovery has accepted the
  talker's newest frame (a rumur liveness property). This holds through rollover and
  through the reset timeout.

The talker's counter is not part of the state. Every sequence number is stored relative
to the talker's next number, so a frame sent moves every stored value down by one. The
decisions depend only on differences modulo the sequence space, so this loses no
behaviour, and the stored RecovSeqNum still takes all 16 values, which is what exercises
rollover. The reset timeout is enabled only while no copy of a passed frame is in flight,
because the timeout is longer than any path's delay. For the match algorithm the talker
sends a frame only when no copy of the previous one is in flight, which is the condition
under which the standard applies that algorithm.

Pipeline model
--------------

The recovery state table is a single-port RAM indexed by stream. An operation reads it in
stage 1, computes in stage 2 and writes in stage 3. An operation is a frame or a visit of
the timer sweep. A visit applies the reset timer, then the latent error test and, when it
is due, the latent error reset, so the model gives each visit two free choices (test or
not, latent reset or not) in place of the timers. Each cycle the model may start one
operation of either stream and may flip the commit for either stream, which sets that
stream's reset flag at the end of the cycle. Frames from the two
member streams' ports reach stage 1 through one arbiter, so back-to-back frames of one
stream from two ports are consecutive operations of that stream, and every interleaving
of sweep operations with frames is explored.

The pipeline stalls and bypasses exactly as follows:

- An operation is held before stage 1 in a cycle in which stage 3 writes, because the RAM
  cannot read and write in one cycle. Stage 3 writes only for an operation that read two
  cycles earlier, so an operation is held for at most two cycles.
- Stage 2 takes the result of stage 3 in place of the read data when both hold the same
  stream (``FORWARD``).
- An operation that finds its stream's reset flag set at stage 1 clears it and computes
  from the reset value, ignoring the forwarded result (``RESET_OVERRIDES_FORWARD``).
- Every operation writes its state back, visits included (``SWEEP_WRITES``).

A sequential reference applies each operation to its own copy of the table in the order
of the stage 1 reads, and applies a commit reset at once. Stage 2 checks its new state,
the frame's pass or discard decision and the latent error signal against the reference.
While the pipeline is empty, the table must equal the reference for every stream without
a pending reset. The liveness property requires that the pipeline can always drain.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Constant
     - Value and meaning
   * - ``SEQ_SPACE``, ``HIST_LEN``
     - 4 and 2
   * - ``TICK_MAX``
     - 0, a timeout visit resets every state that is not in TakeAny
   * - ``LAT_SPACE``, ``LAT_LIMIT``
     - 3 and 0, the latent error difference counter counts modulo 3 and signals when it
       is not zero
   * - streams
     - 2, a symmetric scalarset

Runs
----

Measured with ``make model``, one thread per configuration and all eight side by side, on
an otherwise idle 8-core machine (256 s of wall time in all).

.. list-table::
   :header-rows: 1
   :widths: 34 16 12 38

   * - Configuration
     - States
     - Seconds
     - Outcome
   * - protocol_vector
     - 3,974,360
     - 166
     - no error, liveness holds
   * - protocol_match
     - 6,988
     - 0.2
     - no error, liveness holds
   * - protocol_naive_commit
     - 851
     - 0.01
     - counterexample (expected)
   * - protocol_late_copy
     - 904,174
     - 25
     - counterexample (expected)
   * - pipeline
     - 946,269
     - 251
     - no error, liveness holds
   * - pipeline_no_forward
     - 1,311
     - 0.03
     - counterexample (expected)
   * - pipeline_forward_over_reset
     - 1,351
     - 0.03
     - counterexample (expected)
   * - pipeline_sweep_no_write
     - 1,878
     - 0.2
     - counterexample (expected)

Counterexamples and directed tests
----------------------------------

Each counterexample is a directed test of the recovery unit testbench
(``dv/unit/frer``), where an operation can be placed in a given cycle. The protocol case
is also run at the top level as rcvy_commit_in_flight.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Counterexample
     - Expected result
   * - commit_in_flight
     - Frame n is sent on both member streams, and both copies enter the switch. Copy A
       passes. A commit flips with the stream changed. Copy B, whose first byte came
       before the flip, takes the pending reset and passes a second time.
     - Copy B is discarded as a duplicate under the old state. The first frame of the new
       version is accepted by TakeAny.
   * - late_copy
     - With a 3-bit sequence number and a history of 4, one copy of a frame is held while
       five newer frames pass. Its difference from RecovSeqNum then reads as +3, inside
       the window ahead, and it passes a second time.
     - At 16 bits, a copy 65,532 frames late (difference +4, history 4) is discarded as
       rogue. One frame later it would pass, which is the limit the specification states.
   * - back_to_back
     - Two copies of one sequence number of one stream, from two ports, start in
       consecutive cycles. Without forwarding the second computes on the table entry
       read before the first one's write, and both pass.
     - Exactly one copy passes, and the discard is counted.
   * - reset_over_forward
     - Frame A reads its stream's state, and a changed-stream flip follows in the same
       cycle. Frame B with the same sequence number reads in the next cycle and takes
       the reset, but forwarding hands it A's result, so B is discarded.
     - B is accepted as the first frame after the reset. In the RTL, B is a frame of the
       new version and reads the other state of the stream.
   * - latent_test_reset
     - A frame reads its stream's state in the flip cycle. A sweep visit of the stream
       takes the pending reset in the next cycle but writes nothing, so the frame's write
       leaves the old state in the table.
     - The next frame of the stream is accepted by TakeAny, whatever its sequence number.

Decisions taken in the models
-----------------------------

The models settle the following points, which the specification takes over:

- Recovery state is selected by the version the frame carries. A changed stream keeps its
  old state for old-version frames and starts a fresh one for new-version frames. Because
  the commit engine does not flip again before the old version has drained, two states
  per stream suffice. Two copies of one frame that straddle the flip can both pass, once
  under each state. This is the price of the reset the requirements ask for, and it is
  limited to the frames in flight at the flip.
- The reset flag is taken by the first stage 1 read of the stream, by a frame or by the
  sweep alike, and that operation ignores forwarding and always writes its result.
- Stage 3 forwards to stage 2 on equal stream, and the read is held while stage 3 writes.
  No other bypass is needed, because no operation can read in a cycle in which an older
  operation of the same stream writes.
- The sweep is ordered with frames by its stage 1 read. The pipeline takes a frame in
  preference to the sweep, so a sweep visit waits for a free cycle.
- The reset timeout is applied only to a state that is not in TakeAny, and it must exceed
  the largest difference of path delays.
- Sequence differences are taken modulo the sequence space and read as signed in the
  half range. A frame of the vector algorithm is rogue if the magnitude of its
  difference is at least the history length, and the match algorithm discards only a
  difference of zero. A copy that arrives after more than 2^16 minus the history length
  newer frames is taken as a new frame, so the difference of path delays must stay below
  that many frames. The protocol_late_copy configuration shows this at 3 bits.

Limits
------

The models are small. The protocol model has one stream, a history of 4, a skew of two
frames and four copies in flight. The pipeline model has two streams, a 2-bit sequence
number, a history of 2, and a timer that resets on the first visit instead of counting
down. It keeps one state per stream, with the commit reset as a flag, so the selection
of the state by version is checked only in the protocol model. The RTL keeps two states
per stream in one table, addresses an operation by stream and state, forwards only on
an equal address, and holds a pending reset flag per state. A flip that changes a stream
points the new version at the other state and sets that state's flag. The latent error counter
is checked only for ordering in the pipeline, not against the counters of clause 7.4.4.
The talker of the protocol model never restarts its numbering, and a copy later than two
frames is modelled only in the protocol_late_copy configuration, which is expected to
fail. The match algorithm is checked only with frames spaced wider than the path skew.
Timing is abstract, because the timeout and the sweep rate are modelled as conditions on
order and not in time units.
