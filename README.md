# Corrientes-TSN

Corrientes-TSN is an eight-port time-sensitive Ethernet switch core in SystemVerilog. Ports 0 and 1 run at
10 Gb/s and ports 2 to 7 at 1 Gb/s, each with a 64-bit AXI4-Stream MAC client interface in the switch clock
domain. Frames are stored once in a shared buffer of 4,096 cells of 64 bytes while a shared lookup stage and a
decision pipeline classify, filter, meter and recover them, and they leave through a per-port scheduler with a
gate control list and separate express and preemptable streams. Every table and traffic register is staged in
an admin view and switched to the operational view at one programmed PTP time. The target is 320 MHz on
ASAP7. Every RAM sits behind one of two wrappers, `ct_ram_sp` and `ct_ram_1r1w`. Read data is valid in the
cycle after the read (`ct_ram_1r1w` holds it until the next read), a read and a write of one address in one
cycle of `ct_ram_1r1w` return the old word, and no contents are reset.

```
            rx port 0..7                       shared                               tx port 0..7
 AXIS  +------------------+   keys   +---------------------+          +--------------------------+  AXIS
 ----->| receive, parse,  |--------->| stream id (2,048)   |          | gate control list, hold, |-----> express
       | cell assembly    |<---------| FDB (8,192), VLAN,  |          | guard band, strict prio, |-----> preemptable
       +------------------+  class   | stream config,      |          | two egress contexts:     |-----> hold
          | cells    | record        | stream gates (256)  |          | reader, editor, output   |
          v          v               +---------------------+          +--------------------------+
 +-------------------+   +-------------------------+  enqueue  +------------------+   ^ cells  ^ dequeue
 | cell buffer       |   | decision pipeline:      |---------->| queue manager    |---|--------+
 | 4,096 x 64 B,     |   | filter, meters (512),   |           | frame table, 64  |   |
 | free list         |<--| sequence generation and |           | queues, reference|   |
 +-------------------+   | recovery (1,024), dest  |           | counts           |   |
          |              +-------------------------+           +------------------+   |
          |___________________________________________________________________________|
 APB4 ---> configuration: registers, table commands, commit engine, counters ---> irq
```

The specification of everything seen at the ports and registers is in `doc/interface.rst`. The register
header for software is `sw/ct_regs.h`. The review of the design plan and of the landed design, with the test
that covers each finding, is in `doc/design_review.rst`, and the test plan is in `doc/test_plan.rst`.

## Features

The list below names what is built in this tree. Features that are not built, and built features whose tests
fail, are listed under known issues.

| area | feature |
|---|---|
| ingress | AXI4-Stream receive with `tready` equal to `ready_o`, 64-byte cell assembly with two cells of staging and a pre-allocated next cell, parsing of up to two VLAN tags, R-TAG, IPv4, IPv6, UDP and TCP ports, drops for MAC error, length and no buffer, discard of the fragment cut by reset |
| classification | stream identification in 2,048 entries (four hashed ways of 512 and a stash of 8), null, source, active destination and IP methods, forwarding database of 8,192 entries with learning, relocation of learned entries and aging, VLAN table with member and untagged sets, ingress VLAN filtering, per-stream configuration |
| filtering and policing | stream filters with maximum SDU and oversize blocking, 256 stream gates with lists from a shared pool of 1,024 entries and internal priority values, 512 two-rate three-color meters (color aware, coupling, drop on yellow, mark all red), per-stream filter counters |
| replication and elimination | sequence generation for 1,024 streams, splitting to a port set, sequence recovery (vector with a history of 1 to 32, match), reset timeout, latent error detection, recovery counters, separate recovery states for streams changed by a commit |
| buffer and queues | 4,096 cells with even write and odd read slots, linked free list with one-write splice, frame table by head cell, 64 queues with head caches, multicast reference counts, per-queue and per-port admission |
| egress | gate control list of 256 entries per port in admin and operational banks with cycle time and extension, hold and release with advance times of up to 640 ns, guard band on the exact close of each class's open run (across any number of entries, the cycle wrap and a pending commit), two credit-based shapers per port (idle and send slopes, high and low credit, credit frozen while the class gate is closed), strict priority among eligible classes per stream, per-class maximum SDU at admission and at the queue head, discard of frames that fit no window of their class (DROP_OVERRUN), per-class express or preemptable status, two egress contexts per port, VLAN tag insertion, removal and rewrite, R-TAG insertion and removal, destination rewrite |
| configuration | APB4 slave, table commands routed to their units, admin and operational views of tables and traffic registers, commit at a programmed time with the past-time rule, a check of every written port list at ARM that refuses segments shorter than 128 ns, long runs of empty entries and hold advances above 640 ns, stretch (last segment extended) or cut of running lists, post-commit sync, cancel that leaves every port list and stream gate in its own phase, resume of every list in its phase after a time step, per-port counters with 64-bit byte counters, per-port and per-class transmit and drop counters, interrupt |

## Building and testing

The EDA tools are the ones on the path of the reference machine (Verilator 5.052, slang, Yosys with
`read_slang`, Verible, SymbiYosys). `.ci/run` installs tshark, ccache and scapy, then runs lint, elab, test, formal and mutants.

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation build and on the ASAP7 macro build, Verible format check, and Verilator `-Wall` on the top-level testbench |
| `make elab` | slang unassigned-variable check over the whole design, then Yosys `check -assert` (loops, multiple drivers) and a latch search on every unit of `ct_switch` as its own top and on the top with the units as blackboxes, side by side (`lint/elab.ys` says what is checked where) |
| `make test` | unit testbenches, the reference model's self-tests with scapy pcaps decoded by tshark, and the top-level tests of `dv/tests/tests.list` |
| `make coverage` | merges the coverage data that `make test COVERAGE=1` leaves (line, branch and every `CT_COVER` point of `rtl/`), prints a table per file of `rtl/` and every cover point with its count, and fails below 90% of lines or branches or on a cover point never hit; exclusions and their reasons are in `dv/coverage/exclusions.txt` (outside CI for now) |
| `make formal` | SymbiYosys proofs of `formal/*.sby`, two at a time, one line per proof with its engine, depth and result; an undecided or failed proof fails the target |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to copies of the tree) against their catching tests; the rows caught by a top-level test (18, 51 and 52) build the top-level testbench in their copies and start first. A row listed in `dv/mutants/equivalent.tsv` is instead proved equivalent to the unchanged tree by its command there, and an undecided proof fails the target like a surviving fault |
| `make target-load` | the full-load target at 20,000 frames per port, on a build of its own at `-O2` (outside per-landing CI) |
| `make target-gate` | the scheduled-start target over random lists (outside per-landing CI) |
| `make target-commit` | 200 random commits under full load (outside per-landing CI) |
| `make model` | Murphi model checks of sequence recovery with rumur (outside CI) |
| `make synth` | synthesis of the large units in their own OpenROAD flow runs, two at a time, and of the top level with them as black boxes, then pre-placement timing of the linked netlists on ASAP7; fails on negative setup or hold slack (outside CI) |
| `make pnr` | layout of every unit or part in the OpenROAD flow on ASAP7 at the WC and BC corners, two runs at a time with half the cores each; every run goes on past a failed one, and the report of `make pnr-report` (one line a run) then fails the target for any run that failed or missed (outside CI; `make pnr-<run>` runs one) |
| `make netlist-x`, `make netlist-test` | the synthesized netlist from X in Icarus with every control output checked after reset, and `unicast` on the flattened netlist in Verilator (outside CI, after `make synth`) |

`.ci/run` starts `make elab` in the background, runs `make -j2 lint test`, then `make formal` and `make mutants`, and
reads the result of `make elab` last. Every Verilator build in that run compiles through one ccache in the
build folder, so a planted fault recompiles only the files that its change touches. A top-level test named
in `dv/tests/known_failures.list` is reported as a known failure and does not fail the run.

## Measured results

Each figure names the make target that measured it. Where a run was reduced, left out or made on an earlier
tree, the line says so.

| figure | result | requirement | make target |
|---|---|---|---|
| last byte in to first byte out, 10G to idle 10G express path, other seven ports loaded and aligned | 32 cycles worst | at most 40 cycles | `make test` (`dr6_latency_aligned`) |
| full load on all eight ports, 64-byte unicast | pass, no loss at 20,000 frames per port (160,056 frames matched, 0 unexpected); 717 s of wall time and 706 s of CPU time on a machine shared with synthesis and layout runs, on the tree before the exact close and the list check | no loss at 20,000 frames per port | `make target-load` |
| full load on all eight ports, 1,518-byte unicast | no loss at 60 frames per port; the 20,000-frame run of `make target-load` has never finished: on the tree before the exact close it ran at 2,400 to 8,850 cycles per second on a shared machine and was stopped after 2 h 33 min, at cycle 25 million with 78,108 of 160,000 frames out and no mismatch reported (see known issues) | no loss at 20,000 frames per port | `make test` (`target_load_1518`, reduced count) |
| scheduled start after gate opening | 80 openings on port 5 (and on port 0 in one extra run), each frame started exactly 2 cycles after its opening (unit testbench); at the top level, seed 1, every first frame started at most 2 cycles after its opening in `gcl_gate_open_start` (39 openings, two list cycles), `gcl_commit_all_ports` (24) and `gcl_time_step_forward` (16) | at most 2 cycles | `make test` (`dv/unit/tx`, test `openings`, and the three top-level tests) |
| 200 random commits under full load, changing stream tables, filters, gate bindings and schedules, meters, recovery parameters, VLAN sets, forwarding masks and priority maps (`commit_random_load`, seed 1) | passed, 182,442 frames, 92,915 copies matched and 0 unexpected, every anchor stream complete | each change in the cycle of its effective time, no loss or duplication on unchanged streams | `make target-commit` |
| the same with new port gate control lists on one to eight ports at every commit (`commit_random_all`, seed 1) | passed, 197,098 frames, 1,083 list changes, 101,085 frame starts checked against the lists, `hold_o` compared in 3,087,360 cycles within 3 us of the effective times, 0 unexpected | as above | `make target-commit` |
| line and branch coverage of `rtl/` | 98.8% of lines (2,774 of 2,809) and 96.3% of branches (553 of 574), from all seven unit testbenches and 71 of the 75 top-level runs of `dv/tests/tests.list`, on the tree with the mended recovery count, list engine and egress check but before the appended shaper window and the four new top-level tests (four recovery runs failed there on the reference model's old out-of-order count and left no data). No file is below 91% of lines. Five files are below 90% of branches: `ct_cfg_port` (84.1%), `ct_gcl_window` (86.7%), `ct_rcvy` (88.2%), `ct_gcl_check` (88.9%) and `ct_gcl_far` (88.9%). 87 of 89 cover points are hit, so `make coverage` fails (see known issues) | 90% of lines and of branches, every cover point hit | `make test COVERAGE=1` and `make coverage` |
| formal proofs | all six pass in 43 s of wall time with two at a time, on a machine shared at a load average of about 18: recovery step (vector and match, history 32, rollover, reset timeout and latent error; k-induction, 11 s), commit engine (effective time, flip once, none after a cancel, at an 8-bit block time; k-induction, 13 s), release of multicast copies and discarded heads at 8 cells, each frame freed once and within 19 ready cycles of its last copy (k-induction, 12 s), the shared FIFO (pdr, 9 s), the round-robin arbiter's grant bound (pdr, 3 s), and the free list at 8 cells (bounded to 10 cycles, 32 s) | every proof passes, a bounded one states its depth | `make formal` |
| Murphi model checks of sequence recovery | all eight checks pass (the protocol and pipeline models and six planted counterexamples); the protocol model took 166 s (3,974,360 states) and the pipeline model 251 s (946,269 states), side by side on an otherwise idle machine, 256 s of wall time in all | each model under five minutes | `make model` |
| stream identification capacity | 1,024 random keys, IPv6 included, all insert; the first refusal came between 1,640 and 1,734 keys | 1,024 streams | `make test` (`dr4_sid_capacity` and the lookup unit testbench) |
| forwarding database learning | the first refused learn of random addresses came between 7,380 and 7,426 entries (90.0% to 90.6%, three seeds, lookups at full rate) | at least 6,964 entries (85%) | `make test` (lookup unit testbench) |
| structural checks, 27 unit runs and the top | all pass; 69 s of wall time and 66 s of CPU time at a load average of 14, after the recovery unit's commit flags were written as whole vectors (346 s of CPU time in `ct_decide` alone before) | at most 5 minutes | `make elab` |
| simulation speed, 64-byte load at 500 frames per port (134,080 cycles), two builds run side by side | 12,650 cycles per CPU second for the `-O2` build of `make target-load` with the trailer read at tlast, against 12,010 for an `-O1` build of the earlier testbench; a four-thread build of the design ran at 340 to 1,600 cycles per second of wall time on the shared machine | both full loads in under an hour | `make target-load` |
| planted fault of the decision pipeline (row 18) | killed by `commit_under_traffic` seed 1 (a commit never completes), which passes in 19 s on the unchanged tree (both before the shaper merge); build and run of the copy took 540 s of wall time with 2 build jobs | every planted fault killed | `make mutants` |
| equivalence proof of planted fault 34 (`dv/mutants/prove.sh`) | proved by 1-induction in 44 s and 52 s of wall time in two runs at a load average of about 20, about 45 s of CPU time each, in place of the catching test run of 22 s | every planted fault killed or proved equivalent | `make mutants` |
| top-level testbench build | 155 s of wall time with 8 jobs on an otherwise idle 8-core machine (874 s of CPU time), on the tree before the shaper merge; about 12 minutes with 6 jobs on the machine shared at a load average above 20 | at most 5 minutes | `make test` |
| synthesis and pre-placement timing, whole design | 2,026,900 cells (239,173 flip-flops), 695,903 um2 with 161 RAM macros, -188 ps worst setup slack with ideal clocks and no wires, +48 ps worst hold slack, all failing endpoints in the list check of the gate control list tables (see known issues); 32 min of wall time with the machine shared | 320 MHz on ASAP7 | `make synth` |

### Layout and netlist checks

`make pnr` lays the design out unit by unit with the stock OpenROAD flow on ASAP7 at
3,125 ps, from `syn/config.mk` and `syn/constraint.sdc`, with separate minimum and maximum
delays on every input and output (30% and 5% of the clock) and the WC and BC corners. Units
above about 60,000 cells (`ct_cfg`, `ct_decide`, `ct_psfp`, `ct_tx_port` and `ct_classify`)
are laid out by their parts, and the run for the rest of such a unit places each part as a
macro. A part routes up to M5 with its power pins there, and the placing run connects it from
its M6 straps (`syn/pdn_parent.tcl`). The configuration unit places its eight per-port register
blocks (`ct_cfg_port_regs`), and the filtering unit its stream gate engine, with the rest of
the stream gates laid out in its own run. The receive and transmit ports and the register
blocks are laid out once, with `PORT` = 0. `make pnr-report` prints one line a run.

Each run was made on a machine shared with two to four other layouts, and runs marked
stopped were ended to free the machine before they finished. The `ct_gcl_tables` run is from
the tree before the changes to its RAM request multiplexer and to the list check's request.
The RTL of every other unit in the table is unchanged since its run.

| run | cells | routed | router DRC | WC setup / hold (ps) | BC setup / hold (ps) | result | make target |
|---|---|---|---|---|---|---|---|
| `ct_rst_sync` | 16 | all 17 nets | 0 | +2,004 / +75 | +2,103 / +34 | pass | `make pnr-ct_rst_sync` |
| `ct_time` | 4,379 | all 4,435 nets | 0 | +858 / +16 | +1,563 / +28 | pass, 12 min | `make pnr-ct_time` |
| `ct_tbl_route` | 10,979 | all 14,161 nets | 0 | +399 / +40 | +784 / +37 | pass | `make pnr-ct_tbl_route` |
| `ct_cfg_port_regs` (part) | 7,827 | all 7,826 nets | 0 | +1,320 / +27 | +1,770 / +39 | pass, routed up to M5 | `make pnr-ct_cfg_port_regs` |
| `ct_tx_ctx` (part) | 17,928 | all 18,498 nets | 0 | +632 / +34 | +1,153 / +37 | pass, routed up to M5 | `make pnr-ct_tx_ctx` |
| `ct_buffer` | | | | -307 setup, -475 hold after global routing | | fail, stopped in hold repair | `make pnr-ct_buffer` |
| `ct_gcl_tables` | | | | -614 hold after clock tree synthesis | | fail, stopped in hold repair after 2 h | `make pnr-ct_gcl_tables` |
| `ct_rx_port` | | | | +775 setup after placement, -216 hold on 3,386 endpoints after clock tree synthesis | | stopped in hold repair | `make pnr-ct_rx_port` |
| `ct_fdb` (part) | | | | -319 hold after clock tree synthesis | | fail, hold repair reached its buffer limit | `make pnr-ct_fdb` |
| `ct_meter` (part) | | | | -57 hold after clock tree synthesis | | fail, hold repair reached its buffer limit | `make pnr-ct_meter` |
| `ct_cfg` | | | | -413 setup (`port_cfg_o`), -581 hold after clock tree synthesis | | stopped in global routing | `make pnr-ct_cfg` |

The runs above were made with a 2 um macro halo, except the buffer (10 um at 30% utilization)
and the configuration unit (10 um at 10%, after a first attempt with 2 um failed detailed
placement), and the parts at 40% utilization. The present settings
(a 10 um halo everywhere, 30% for parts and for the buffer and the queue manager) follow from
those failures, and no run has been made with them. `ct_rcvy` failed detailed placement with
the 2 um halo, `ct_stream_gate_engine` finished global routing with congestion on four layers
at 40%, and the detailed routing of `ct_scheduler` was ended by the machine's out-of-memory
handler at 9.6 GB while three other layouts ran. `ct_stats`, `ct_queue_mgr`, `ct_gcl_engine`,
`ct_sid_table`, `ct_decide`, `ct_psfp`, `ct_tx_port` and `ct_classify` were not run.

`make netlist-x` starts a synthesized netlist from X in Icarus and checks that every control
output is known after reset, and that it is not without a reset. It passed on the flow
netlists of eleven units of this tree taken alone (`ct_time`, `ct_gcl_tables`, `ct_buffer`,
`ct_stats`, `ct_rx_port`, `ct_queue_mgr`, `ct_cfg`, `ct_tx_port`, `ct_psfp`, `ct_tbl_route`
and `ct_rst_sync`, whose reset-free run cannot fail because the synchronizer fills with
ones). `make netlist-test` runs `unicast` on the flattened netlist in Verilator. Neither has
run on the whole switch. On the netlists of `make synth` linked into one design (1.8 million
cells, a 98 MB netlist), the Icarus compile of `make netlist-x` passed 14 GB of memory and was
stopped before it could exhaust the machine.

### Synthesis and timing

`make synth` runs Yosys with the slang front end and the flow's ABC speed script through the OpenROAD flow,
once for each unit in the table below and once for the top level with those units as black boxes. OpenSTA
then links all netlists into one design and times it at the slow corner (SS, RVT) against the 3.125 ns
clock, inter-unit paths included. The figures have no wire load and no buffering of high-fanout nets, so
they are an estimate ahead of layout. Recovery and removal checks are off, because the reset tree is not
buffered before placement. Hold is checked at the slow corner with ideal clocks only, and the fast
corner was not examined. The eight receive and eight transmit ports are timed from one netlist each, built
with `PORT` = 0, because the port number only sets a constant. One flow run over the whole design was killed
by the machine's out-of-memory handler at 5.2 GB, 17 minutes into synthesis, which is why the units are
built apart.

| unit | instance | cells | flip-flops | area (um2) | worst setup slack (ps) | worst path, start to end |
|---|---|---|---|---|---|---|
| receive ports (8) | `g_rx` | 385,168 | 75,128 | 54,836 | +1,075 | `u_cfg/u_commit/ver_o` to `g_rx[0].u_rx_port/u_ip_fifo/count_o[1]` |
| transmit ports (8) | `g_tx` | 1,050,872 | 88,176 | 131,675 | +49 | `u_time.now_o[2]` to `g_tx[0].u_tx_port/u_gcl/u_eval/ttc_o[145]` |
| lookup | `u_classify` | 150,568 | 17,084 | 128,668 | +1,322 | `u_cfg/u_commit/ver_o` to `u_classify/r0_hdr_q[102]` |
| filters, gates and meters | `u_psfp` | 106,635 | 13,947 | 49,912 | +838 | `u_psfp/u_meter/g_state[0].u_state` to `u_psfp/u_meter/c_refill_c_q[45]` |
| decision pipeline | `u_decide` | 64,042 | 10,893 | 52,128 | +1,099 | `u_queue_mgr/g_next[0].u_next_frame.link_state_q[0]` to `u_decide/u_rcvy/u_cnt_ram` |
| queue manager | `u_queue_mgr` | 52,254 | 7,264 | 94,021 | +1,079 | `u_cfg/u_commit/ver_o` to `u_queue_mgr/port_cells_q[12]` |
| configuration | `u_cfg` | 91,662 | 8,474 | 10,914 | +1,147 | `psel_i` to `u_cfg/u_commit/reached_q` |
| counters | `u_stats` | 51,262 | 11,389 | 19,943 | +1,076 | `paddr_i[7]` to `u_stats/high_q[114]` |
| cell buffer | `u_buffer` | 10,173 | 1,509 | 102,058 | +1,473 | `u_cfg/ready_o` to `u_buffer/u_free_list/list_count_q[9]` |
| gate control list tables | `u_sched_tables` | 53,160 | 4,254 | 50,355 | -188 | `u_time.now_o[2]` to `u_sched_tables/g_list_check[6].u_check/read_index_q[7]` |
| table command routing | `u_tbl_route` | 7,208 | 543 | 852 | +2,166 | `u_cfg/ready_o` to `u_tbl_route/done_req_o[512]` |
| block time | `u_time` | 509 | 509 | 193 | +1,894 | `u_time.now_o[5]` to `u_time.now_o[41]` |
| top level glue and reset synchronizer | `u_rst_sync`, glue | 3,387 | 3 | 348 | +2,996 | |
| output ports | | | | | +1,214 | `psel_i` to `pslverr_o` |

The table is from one `make synth` of the present tree, which took 32 min of wall time on the
machine shared with three layouts, and 8.0 GB for the timing step. The worst setup slack is
-188 ps, on 500 endpoints of the list checks in the gate control list tables. The path starts
at the block time, which reaches 157 loads of one transmit port through a single inverter
(610 ps, because nothing is buffered before placement), runs through the list engine's next
transition compare and the entry-0 reader's read request, and ends in the list check's state,
which advances only in the cycles that the engine's read leaves it. Three earlier stages of
the same path were cut in this tree (the commit's flip now leaves a flip-flop, and the engine's
read request no longer passes through the check or the other table accesses on its way to the
RAM), which took the figure from -450 ps to -188 ps. The port registers of the configuration unit grew by
11,367 cells when they became one module per port, mostly in the selection of the
operational and admin views, which each block now gives out whole.

## Known issues

Each line gives the issue and its reason.

- `make synth` fails. The linked timing of the present tree misses setup by 188 ps on 500 endpoints in the list checks of the gate control list tables, on a path from the block time through the list engine's next-transition compare and its entry-0 read request into the check's state, which advances only in the slots the engine leaves. 610 ps of it is one unbuffered inverter that drives 157 loads of the block time, which placement would buffer, but the target times the netlists as synthesized. Taking the engine's read out of the check's next state needs the check to learn of a lost slot a cycle later, which was not done.
- The look-ahead close saturates about 256 ns below the specification's 262,143 ns, because it is counted from the previous cycle's block time. On a 100M port whose stream holds frames ending more than about 96 us ahead, this can choose a frame later than the rule allows, but never send one wrongly.
- A far close computed just before a very short segment cut at a commit's effective time can be reported up to 4 cycles early.
- The exact close grows the transmit port by 15,533 generic cells (18%) and 1,805 flip-flops, and the list check grows the gate control list tables by 27,593 generic cells and widens their RAM words from 42 to 186 bits.
- The top-level test of a time step during a list check (`gcl_step_during_check`) keeps every class open across the resume time and the effective time, so none of its starts is judged against a close, and its flip does not wait for the check. It allows the first start up to 30 cycles after the step, where the specification gives 5, because the specification gives no turnaround time between frames on a stream. The hold of a port whose flip waits for its check is tested only in the list engine's unit testbench.
- The commit that the list check refuses stays armed for up to 800 cycles, so software that polls COMMIT_STATUS right after an ARM sees it armed before it sees the refusal.
- The top-level check that a shaped class is not passed over for a lower class while it has credit applies only behind a frame of more than two cells (counted with a tag and an R-TAG), because every cell of a shorter frame can be requested, and the lower frame chosen, before that frame's first beat. It takes as the latest cycle of credit the first in which the replayed credit less the idle slope over the running window is zero or more, which holds wherever the frames before were chosen. Three other bounds of the same check are not shown to hold for frames chosen behind a busy stream, although none fails on the listed seeds: the latest start of a frame chosen on an idle stream uses the replay that places every choice 12 cycles before the first beat, the early replay takes the first beat of the frame ahead as the earliest choice, and the highest credit at a choice assumes that no window still ran at the real choice.
- A shaper's credit is charged when its frame is chosen, which is up to about two cells' transmission before its stream is free. A shaped class whose credit turns positive in that time waits behind the lower class chosen meanwhile.
- The top-level shaper tests other than `cbs_credit_replay` bound the credit rather than replay it exactly, because the admission cycle and the selection of a frame chosen behind a busy stream are not visible at the ports. `cbs_credit_replay` predicts the start of a frame chosen ahead of its gate's opening to the cycle, and checks a frame chosen inside a window only against the 9 to 16 cycles that the specification gives. It covers one 1G port and one seed.
- The per-class counters count frames only. Per-class byte counters would pass the 4,096-bit limit for flip-flops and need a RAM with an update queue.
- The 1,518-byte full load at 20,000 frames per port has never run to completion. It needs about 79 million cycles, and the best speed measured for it is 8,900 cycles per second (single-threaded `-O2` build, shared machine), which is about two and a half hours and misses the one-hour target for `make target-load`. A profile of a 64-byte load puts over 80% of the time in the evaluation of the design itself, so the testbench alone cannot close the gap, and a four-thread build of the design ran slower than one thread on the shared machine.
- The scheduler chooses a frame 256 ns (the egress lead) ahead of its gate and measures the guard band from that time, so no frame is chosen in the last 256 ns before its gate closes, and a short frame that would still fit there is refused.
- The timing figures of `make synth` are taken before placement, with ideal clocks, no wires and no buffering, so the margins will shrink in layout. The layouts made so far are in the section above.
- A frame that no longer fits when its stream becomes free, because the MAC took the previous frame slower than the line rate, waits in its egress context and holds its stream until a window in which it fits. A frame that fits no window of the list is discarded instead.
- The 2 us bound on the discard of a frame that fits no window was measured only in the egress port unit testbench (at most 858 ns for a frame discarded from an egress context, which reads at most the two cells it had staged), and it is not checked at the top level under load.
- A CANCEL that comes after the normal end of a stretched cycle keeps the stretched gate state for 1,536 ns before the old list resumes, because the stretch has already been shown at the port. A class that the stretch closes stays closed that long.
- For up to 8 cycles after a CANCEL a transition of the old list can come late, and for 32 cycles a close can be reported early, because the list engine rebuilds its window in that time.
- A port list resumes exactly at 4,096 ns after a time step only while the block time advances by at most 12 ns a cycle, and a stream gate at 16,000 ns only while it advances by at most 3.8 ns a cycle and the running stream gate lists hold 1,024 entries or fewer in all, because the resume is computed sequentially. Beyond that the held state lasts longer.
- A commit whose effective time is less than 16 cycles after a time step can hold its written port lists until 4,096 ns after the flip. A stream gate written in a commit that flips in the 1,040 cycles before a step, or before its resume time, can show its held state for up to 1,024 cycles past the resume time.
- The reference model does not predict a commit pending across a time step, and no top-level test exercises one. The rules for a step during the computation of the effective time, for a commit armed during the hold, and the zero close times right after a step are not covered by any test. The cancel of a port list past the normal end of a stretched cycle is in the model and its self-test but in no top-level test.
- Advanced edges of `hold_o` are tested with advances up to 150 ns only, so their lateness bounds after a step or a cancel are checked only that far.
- The reference model decides the maximum SDU discard of a copy deeper in a queue when the commit takes effect, not when the copy becomes the head, so a second commit that raises the limit first is not modelled. It accepts either outcome for a copy at the front of its flow, or on a port that was transmitting, when the commit took effect.
- The minimum stream gate interval for exact first-byte evaluation is 12 us, because the gate engine visits a gate every 4 cycles.
- The reference model cannot predict a meter result that depends on the exact metering time, so the top-level meter tests use rates and spacings that avoid such frames, and target 4 uses zero-rate meters.
- The random commit tests of target 4 leave oversize blocking, splitting, the hold and release advances and the port speeds unchanged. The port lists they commit close at most one class for 1 to 3 us in one list of four, because longer closures would hold back more traffic than full load leaves room for.
- Flip-flop counters: the 8 x 22 per-port counters sit in flip-flops with an adder each, where a RAM with one update a cycle would be smaller.
- A front end holds two cells of staging. When a frame ends with a short cell and the next frame follows at full bus rate while buffer writes are held back, the next frame is dropped as no buffer. Line-rate traffic does not produce this.
- An egress context leaves a gap within a frame when an urgent read waits four cycles or more and its MAC takes beats faster than the reads arrive. For a MAC that takes a beat in every cycle the gap lasts at most one cycle for each cycle of wait beyond three. The specification allows such gaps for a MAC that pulls faster than line rate, and `a_no_underrun` accepts a gap only while the context's read is still open 7 cycles after its request. No bound on the wait of an urgent read has been shown for eight ports pulling at line rate, so a read that waits that long under line-rate pulling would not be reported by the assertion, only by the gap check of the transmit port testbench, and the top-level testbench does not check for gaps.
- The guaranteed stream identification capacity is any 8 keys, and the guaranteed forwarding database capacity any 4 keys. Larger figures are measured on random keys.
- An SA hit renews the entry's age only through a learning request, so only passed frames on ports with learning enabled keep entries alive.
- The planted fault of row 24 (the last-gate line of the old stream gate step) left the table because the stream gate resume replaced its line. Row 21 (a line of the list engine's evaluation) left the table because the exact close replaced its line. Rows 33 to 40 were drawn for the stream gate resume, the list engine's countdown, the shared FIFO and the round-robin arbiter, and rows 41 to 50 for the longest window, the list engine's evaluation, the list check, the far close and the entry-0 reader, one control and one data line each. Rows 51 and 52 (the relocation branch of a forwarding database INSERT and the reset value of one decision stage's valid flag) were chosen by hand rather than drawn, and `fdb_insert_relocation` and `reset_decision_sweep` catch them, so 50 rows run. The draw leaves out simulation-only blocks, the later lines of a check macro and the condition of an error call.
- `reset_decision_sweep` sweeps the reset over one 64-byte broadcast from one 10G port only, so a stage that holds a frame longer for a 1G source, a longer frame or a stream copy is caught at fewer offsets or not at all. Rows 51 and 52 are caught by top-level tests only, and neither the lookup nor any other unit testbench has a case for them.
- Row 46 of the planted faults (`fetched_q` of the list check after a stop) cannot be killed either, because the start that ends the idle state clears the flag before it is read, and it is proved equivalent in the same way (`dv/mutants/check_fetched_equiv.sv`, 1-induction in 56 s). Row 48 (the reset value of the far close's run past the effective time, which is loaded in every cycle and not read in the first cycle after a reset) is proved equivalent by `dv/mutants/far_after_eff_equiv.sv` (46 s).
- Row 34 of the planted faults, the reset value of the stream gate resume's cycle register (`cycle_q`), cannot be killed by a test, because every gate of a group has its cycle time loaded before the walk reads it. It is proved equivalent instead, by a SymbiYosys miter of the module against the row's copy in which every other register agrees and `cycle_q` may differ only while its gate waits for its load (`dv/mutants/resume_cycle_equiv.sv`). eqy left the module undecided, because its induction cannot carry that relation and a walk can take about a thousand cycles. A change to the resume's states or load order can leave the proof undecided, and then `make mutants` fails until the relation is updated. Rows 9 and 10 remain waived. The same kind of proof of the scheduler, which contains the credit-based shapers, was still undecided after 5 to 16 minutes with each of five engines (k-induction with bitwuzla, yices and boolector, abc pdr, and abc scorr before pdr), and row 9 also needs the frame-end contract that `a_order_no_underflow` checks as an assumption.
- `.ci/run` misses its 15-minute aim. Its last run, on a clean clone with an empty HOME of a tree that differs from this one only in the README and in the comment table of run sizes in `syn/syn.mk`, passed in 1,820 s on an 8-core machine that was otherwise idle: lint and tests took 799 s (8 unit checks and 87 top-level runs pass, with no known failures), formal ended clean at 811 s, and the 50 planted faults took the rest (45 killed, 3 proved equivalent, rows 9 and 10 waived). The top-level testbench build time was not read out of that run. Coverage is not part of `.ci/run`, so the 30-minute aim for a run that includes coverage, formal and all planted faults has not been measured.
- `make formal` does not prove the linked queues of the queue manager (only the reference counts of the release, with discarded heads), the bound on the buffer's write slots, the receive FIFOs' skid registers or the queue manager's enqueue register. The release is proved with one-cell frames and completions from three contexts, and at full size its free bound is only asserted in simulation (`a_free_bound` in the buffer unit testbench). The free list proof is bounded to 10 cycles at 8 cells, which does not reach the reuse of cells from the linked list, and the commit engine is proved at an 8-bit block time and a 4-bit cycle time through its parameters.
- The buffer's write arbiter shares one round-robin pointer between the 10G and 1G ports. A proof trace in which 1G ports wrote back to back, which line rate does not allow, kept port 7 waiting for more than 24 cycles. With every port limited to its line rate the bound was not decided.
- `make coverage` fails because two cover points are never hit: `c_far_after_cancel` of the list engine and `c_reset_over_forward` of sequence recovery, which the recovery unit case `reset_over_forward` is meant to hit. Verilator 5.052 does not count an `if` or `case` arm whose statement is a `return`, so the register reads of `class_read` and `sched_read` in `ct_cfg_port` (11 lines and 11 branches) and the first two arms of `run_before` in `ct_gcl_check` (4 lines and 2 branches) are counted as missed even when they run. For the same reason the data cannot show whether the excluded default arms of `class_read` and `sched_read` are ever reached. Coverage is not part of `.ci/run`, because the instrumented model runs at about half the speed of the plain one (1.9 times the CPU time on three tests), which would take the run past its 30-minute aim.
- `make pnr` fails. Every run with a large die (about 25,000 cells or more, or many RAM macros) that reached clock tree synthesis misses hold at its inputs, because the clock tree of a unit laid out alone puts about 0.4 to 1.1 ns of latency at its flip-flops, while the constraints let an input change 5% of the clock (156 ps) after the ideal edge at the pin, so each input path needs that latency as added delay. Hold repair stalled (gate control list tables -614 ps, buffer -475 ps, receive port -216 ps on 3,386 endpoints) or reached its limit of inserted buffers (forwarding database -319 ps, meter -57 ps). Outputs of the large dies miss setup for the same latency (buffer -307 ps on `wr_ready_o`, which is also combinational from the read requests, and configuration unit -413 ps on `port_cfg_o`). At the top level both ends of such a path sit behind the same clock tree, so a budget that counts the clock latency at a unit's pins would model it, but that changes the port delays of the constraints and was not done.
- `make pnr` has not run `ct_stats`, `ct_queue_mgr`, `ct_gcl_engine`, `ct_sid_table`, `ct_decide`, `ct_psfp`, `ct_tx_port` or `ct_classify`, and `ct_rcvy`, `ct_stream_gate_engine` and `ct_scheduler` failed for reasons that the present settings address (macro halo, utilization of parts) or that came from the shared machine (memory), and were not run again. No run has been made with the present halo and utilization settings. `ct_sid_table` is 88,461 cells with its hashes, 78,791 of them in the one module, which has no submodules to split it by. Two runs at a time can pass 24 GB of memory in detailed routing (9.6 GB for the scheduler part alone), and `PNR_JOBS=1` avoids that at twice the wall time.
- `make netlist-test` and `make netlist-x` have not run on the whole switch: the Icarus compile of the linked netlist needs more than 14 GB, and the Verilator build of the flattened netlist has never been compiled. The netlist checks use the project's own RAM models, which hold read data between reads, where the platform's model drives X.
- A unit laid out alone budgets 30% of the clock at its inputs and outputs, so a path that is combinational on both sides of a unit boundary is timed only by the linked timing of `make synth`.
- The relocation of forwarding database entries was reviewed after the plan's review, from the specification alone (DR-24 to DR-34). The lower aging bound is tested on seed 1 of the lookup unit testbench only, because its case takes about three million cycles.
- A learn request can find eight requests ahead of it, seven in the learn queue and one in progress, while the learn latency bound of 8,800 cycles counts seven. The lookup unit testbench saw eight ahead under a learn flood, and its longest latency was 1,968 cycles.
- A refresh that finds the learn queue full is dropped, so under a flood of new source addresses a station that keeps sending can age out and be flooded to.
- Relocation is restricted while an aging sweep runs, and about a quarter of the learns made during an aging sweep of a table filled to its first failure failed in the lookup unit testbench.
