`include "ct_assert.svh"

module ct_gcl_engine
  import ct_pkg::*;
#(
    localparam int unsigned TTC_W = 20
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,
    input logic  time_step_i,

    input sched_cfg_t [1:0] sched_cfg_i,
    input logic             ver_i,
    input logic             flip_i,
    input logic             commit_pending_i,
    input time_t            commit_eff_i,
    input logic             commit_cancel_i,
    input logic             written_i,
    input logic             check_busy_i,

    input logic [NUM_TC-1:0]              tc_preempt_i,
    input logic [       1:0][WIRE_NS_W:0] busy_ns_i,

    output logic                   rd_en_o,
    output logic                   rd_bank_o,
    output logic      [GCL_AW-1:0] rd_addr_o,
    input  gcl_word_t              rd_data_i,

    output logic [NUM_TC-1:0]            gate_o,
    output logic [NUM_TC-1:0][TTC_W-1:0] ttc_o,
    output logic [NUM_TC-1:0]            gate_ahead_o,
    output logic [NUM_TC-1:0][TTC_W-1:0] ttc_ahead_o,
    output logic                         hold_o,

    output logic                 seg_push_o,
    output logic [   NUM_TC-1:0] seg_gates_o,
    output logic [GCL_DUR_W-1:0] seg_dur_o,
    output logic                 seg_first_o,
    output logic                 seg_last_o,
    output logic                 list_resume_o,
    output logic                 list_join_o
);

  localparam int unsigned REM_W = 36;
  localparam int unsigned SLOTS = 8;
  localparam int unsigned OFF_W = 34;
  localparam int unsigned ADV_W = 8;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned LEAD_W = 13;
  localparam int unsigned RESUME_LEAD_NS = 4096;
  // A stretch seen by a cancel is already on the port, so the old list is resumed as soon as
  // the walk allows, which takes at most 340 cycles.
  localparam int unsigned CANCEL_LEAD_NS = 1536;

  typedef logic signed [REM_W-1:0] rem_t;
  typedef logic [OFF_W-1:0] off_t;

  // segments are built no further than this ahead, which keeps every countdown in range
  localparam rem_t BUILD_LIMIT = rem_t'(64'h2_0000_0000);
  localparam rem_t REM_MAX = rem_t'(64'h4_0000_0000);
  localparam off_t IDLE_CYCLE = off_t'(64'h8000_0000);

  typedef struct packed {
    logic              valid;
    logic [NUM_TC-1:0] gates;
    logic              hold;
    rem_t              rem;
  } slot_t;

  typedef slot_t [SLOTS-1:0] window_t;

  typedef enum logic [2:0] {
    G_CYCLE,
    G_READ,
    G_DATA,
    G_PUSH,
    G_END,
    G_RESUME
  } gen_state_e;

  // time base: every countdown in the registers is relative to the previous cycle's now
  logic [ADV_W-1:0] now_low_q;
  logic [ADV_W-1:0] adv;

  // window
  window_t slot_q, slot_d;
  window_t slot_now;
  logic [COUNT_W-1:0] count;
  logic [1:0] ended;
  logic [1:0] first_now;

  // generator
  gen_state_e gen_q, gen_d;
  rem_t gen_rem_q, gen_rem_d;
  logic bank_q, bank_d;
  logic [GCL_LEN_W-1:0] len_q, len_d;
  logic [31:0] cycle_q, cycle_d;
  logic [31:0] ext_q, ext_d;
  time_t base_q, base_d;
  time_t base_old_q, base_old_d;
  logic [GCL_AW-1:0] idx_q, idx_d;
  off_t off_q, off_d;
  off_t cyc_len_q, cyc_len_d;
  off_t span_q, span_d;
  logic eff_end_q, eff_end_d;
  logic hold_q, hold_d;
  logic joined_q, joined_d;
  logic captured_q, captured_d;
  logic held_q, held_d;
  slot_t seg_q, seg_d;
  off_t seg_dur_q, seg_dur_d;
  gcl_run_t [NUM_TC-1:0] seg_run_q, seg_run_d;

  // open run of each class after the last segment built, or the list's head run while the
  // cycle in build has no segment yet
  gcl_run_t [NUM_TC-1:0] front_run_q, front_run_d;
  logic front_fresh_q, front_fresh_d;
  logic front_ok_q, front_ok_d;

  // old list saved where the commit first changed it, for a cancel
  logic sv_valid_q, sv_valid_d;
  gen_state_e sv_gen_q, sv_gen_d;
  rem_t sv_rem_q, sv_rem_d;
  rem_t sv_rem_now;
  logic [GCL_AW-1:0] sv_idx_q, sv_idx_d;
  off_t sv_off_q, sv_off_d;
  off_t sv_cyc_q, sv_cyc_d;
  slot_t sv_seg_q, sv_seg_d;
  off_t sv_seg_dur_q, sv_seg_dur_d;
  gcl_run_t [NUM_TC-1:0] sv_seg_run_q, sv_seg_run_d;
  logic sv_hold_q, sv_hold_d;
  gcl_run_t [NUM_TC-1:0] sv_front_run_q, sv_front_run_d;
  logic sv_front_fresh_q, sv_front_fresh_d;
  logic sv_front_ok_q, sv_front_ok_d;
  window_t shadow_q, shadow_d;
  window_t shadow_now;

  logic active;
  logic last_entry;
  gcl_entry_t entry;
  off_t cycle_eff;
  off_t ext_eff;
  off_t dur;
  off_t dur_nom;
  off_t off_next;
  rem_t eff_diff;
  logic diverge;
  logic push;
  logic cycle_end;
  logic room;
  logic stall;
  logic cancel;
  logic cancel_resume;
  logic join_flip;
  logic resume;
  logic [LEAD_W-1:0] resume_lead;
  logic gen_rd;

  // resume of a list at its phase
  logic phase_start;
  logic phase_abort;
  logic phase_busy;
  logic phase_found;
  logic phase_ready;
  logic phase_rd_en;
  logic [GCL_AW-1:0] phase_rd_addr;
  logic [GCL_AW-1:0] phase_index;
  logic [NUM_TC-1:0] phase_gates;
  logic phase_hold;
  off_t phase_offset;
  off_t phase_rest;

  // effective time as a countdown
  rem_t eff_rem_q;
  logic eff_counted;
  logic eff_known;
  logic eff_valid;
  logic eff_stale_q;
  logic eff_stale;
  logic blind;
  logic capture;
  rem_t eff_from_cycle;

  // head runs of the lists and the far close
  logic spare;
  logic head_rd_en;
  logic head_rd_bank;
  logic [GCL_AW-1:0] head_rd_addr;
  logic join_now;
  logic list_drop;
  logic admin_want;
  logic admin_drop;
  logic head_ok;
  gcl_run_t [NUM_TC-1:0] head_run;
  logic [NUM_TC-1:0] head_full;
  logic admin_ok;
  gcl_run_t [NUM_TC-1:0] admin_run;
  logic [NUM_TC-1:0] admin_full;
  logic pend_seen;
  logic pend_ready;
  logic end_now;
  logic far_kill;
  logic far_ready;
  logic far_valid;
  gcl_run_t [NUM_TC-1:0] far;
  gcl_run_t [NUM_TC-1:0] front_from;

  sched_cfg_t oper_cfg;
  // the admin advances are not used before they become operational
  /* verilator lint_off UNUSEDSIGNAL */
  sched_cfg_t admin_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic window_t shift(input window_t window, input logic [1:0] pops);
    window_t shifted;
    shifted = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot + int'(pops) < SLOTS) begin
        shifted[slot] = window[slot+int'(pops)];
      end
    end
    return shifted;
  endfunction

  function automatic window_t append(input window_t window, input slot_t seg);
    window_t appended;
    appended = window;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!window[slot].valid && (slot == 0 || window[slot-1].valid)) begin
        appended[slot] = seg;
      end
    end
    return appended;
  endfunction

  assign oper_cfg  = sched_cfg_i[ver_i];
  assign admin_cfg = sched_cfg_i[!ver_i];
  assign adv       = now_i[ADV_W-1:0] - now_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_low_q <= '0;
    end else begin
      now_low_q <= now_i[ADV_W-1:0];
    end
  end

  ct_gcl_countdown #(
      .REM_W(REM_W),
      .ADV_W(ADV_W)
  ) u_countdown (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .now_i    (now_i),
      .step_i   (time_step_i),
      .pending_i(commit_pending_i),
      .eff_i    (commit_eff_i),
      .rem_o    (eff_rem_q),
      .valid_o  (eff_counted)
  );

  // while the port's list is under check its run values are being written, so the effective
  // time is held back until the check ends
  assign eff_known = eff_counted && !check_busy_i;
  assign eff_valid = eff_known && !commit_cancel_i;

  // A step leaves the effective time unknown for a few cycles, and it can fall inside the
  // hold. No close time is given until it is known again, but only once the port's list check
  // has ended, because a commit under check is not yet pending for the guard band.
  assign eff_stale = commit_pending_i && written_i
      && (time_step_i || (eff_stale_q && !eff_counted));
  assign blind = eff_stale_q && !check_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eff_stale_q <= 1'b0;
    end else begin
      eff_stale_q <= eff_stale;
    end
  end

  // list in force
  assign active = (len_q != '0) && (cycle_q != '0);
  assign cycle_eff = active ? off_t'(cycle_q) : IDLE_CYCLE;
  assign ext_eff = active ? off_t'(ext_q) : '0;
  assign last_entry = !active || (GCL_LEN_W'(idx_q) == len_q - GCL_LEN_W'(1))
      || (len_q > GCL_LEN_W'(GCL_DEPTH) && idx_q == '1);
  assign entry = active ? rd_data_i.entry : '{
          op: GCL_SET_GATES,
          gates: '1,
          interval: 32'h8000_0000
      };
  assign eff_from_cycle = eff_rem_q - (gen_rem_q - rem_t'(off_q));
  assign eff_diff = eff_rem_q - gen_rem_q;

  // The walk of a resume owns the read port while it runs. Head runs are read in the
  // cycles that the builder and the walk leave free, and never while the builder waits to
  // take the data of its own read, which a commit or a cancel can hold back.
  assign gen_rd = (gen_q == G_READ) && active && !phase_busy;
  assign spare = !gen_rd && !phase_rd_en && (gen_q != G_DATA);
  assign rd_en_o = gen_rd || phase_rd_en || head_rd_en;
  assign rd_bank_o = head_rd_en ? head_rd_bank : bank_q;
  always_comb begin
    if (head_rd_en) begin
      rd_addr_o = head_rd_addr;
    end else if (phase_busy) begin
      rd_addr_o = phase_rd_addr;
    end else begin
      rd_addr_o = idx_q;
    end
  end

  // window occupancy and the countdowns at this cycle's now
  always_comb begin
    count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_now[slot] = slot_q[slot];
      slot_now[slot].rem = slot_q[slot].rem - rem_t'(adv);
      shadow_now[slot] = shadow_q[slot];
      shadow_now[slot].rem = shadow_q[slot].rem - rem_t'(adv);
      count = count + COUNT_W'(slot_q[slot].valid);
    end
  end

  // pop the segments that have ended, up to two because a cut can leave a very short one,
  // and never the last one, whose state stays in force until the next is built
  assign ended[0] = slot_q[0].valid && slot_q[1].valid && slot_now[0].rem <= 0;
  assign ended[1] = ended[0] && slot_q[2].valid && slot_now[1].rem <= 0;
  assign first_now = 2'(ended[0]) + 2'(ended[1]);

  assign room = (count < COUNT_W'(SLOTS)) && (gen_rem_q < BUILD_LIMIT);
  assign dur = (seg_dur_q < cyc_len_q - off_q) ? seg_dur_q : cyc_len_q - off_q;
  assign dur_nom = (seg_dur_q < cycle_eff - off_q) ? seg_dur_q : cycle_eff - off_q;
  assign off_next = off_q + dur;
  assign sv_rem_now = sv_rem_q - rem_t'(adv);

  // the first step of a cycle ended by a commit that leaves the old list's own cycle: the
  // one that reaches a cut end, or the first one past the end of a stretched cycle's own length
  assign diverge = eff_end_q && !sv_valid_q && (gen_q == G_PUSH)
      && (((cyc_len_q < cycle_eff) && (seg_dur_q >= cyc_len_q - off_q))
          || ((cyc_len_q > cycle_eff) && (seg_dur_q > cycle_eff - off_q)));

  // a commit seen by a written list that has not joined its new list yet; during a hold only
  // when it falls inside the hold
  assign capture = eff_valid && written_i && !joined_q && !captured_q
      && ((gen_q != G_RESUME) || (eff_rem_q < gen_rem_q));

  assign cancel = commit_cancel_i && written_i;
  assign cancel_resume = cancel && sv_valid_q && ((sv_gen_q == G_RESUME) || (sv_rem_now <= 0));
  assign join_flip = flip_i && written_i && !joined_q;
  assign resume = time_step_i || join_flip || cancel_resume;
  assign stall = capture || cancel || resume;

  // A cancel inside the hold of a step keeps that step's resume time, which is then less than
  // the full lead ahead, so only the low bits of its countdown are taken.
  always_comb begin
    resume_lead = LEAD_W'(RESUME_LEAD_NS);
    if (cancel_resume && !time_step_i && !join_flip) begin
      if (sv_gen_q == G_RESUME) begin
        resume_lead = LEAD_W'(sv_rem_q) - LEAD_W'(adv);
      end else begin
        resume_lead = LEAD_W'(CANCEL_LEAD_NS);
      end
    end
  end

  always_comb begin
    logic save;
    logic save_nominal;
    logic use_new;
    logic use_old;
    logic resume_active;

    gen_d            = gen_q;
    gen_rem_d        = gen_rem_q - rem_t'(adv);
    bank_d           = bank_q;
    len_d            = len_q;
    cycle_d          = cycle_q;
    ext_d            = ext_q;
    base_d           = base_q;
    base_old_d       = base_old_q;
    idx_d            = idx_q;
    off_d            = off_q;
    cyc_len_d        = cyc_len_q;
    span_d           = span_q;
    eff_end_d        = eff_end_q;
    hold_d           = hold_q;
    joined_d         = joined_q;
    captured_d       = captured_q && commit_pending_i;
    held_d           = held_q && (first_now == '0);
    seg_d            = seg_q;
    seg_dur_d        = seg_dur_q;
    seg_run_d        = seg_run_q;
    front_run_d      = front_run_q;
    front_fresh_d    = front_fresh_q;
    front_ok_d       = front_ok_q;
    sv_valid_d       = sv_valid_q;
    sv_gen_d         = sv_gen_q;
    sv_rem_d         = sv_rem_now;
    sv_idx_d         = sv_idx_q;
    sv_off_d         = sv_off_q;
    sv_cyc_d         = sv_cyc_q;
    sv_seg_d         = sv_seg_q;
    sv_seg_dur_d     = sv_seg_dur_q;
    sv_seg_run_d     = sv_seg_run_q;
    sv_hold_d        = sv_hold_q;
    sv_front_run_d   = sv_front_run_q;
    sv_front_fresh_d = sv_front_fresh_q;
    sv_front_ok_d    = sv_front_ok_q;
    push             = 1'b0;
    cycle_end        = 1'b0;
    save             = 1'b0;
    save_nominal     = 1'b0;
    use_new          = 1'b0;
    use_old          = 1'b0;
    resume_active    = 1'b0;
    phase_start      = 1'b0;
    phase_abort      = 1'b0;
    slot_d           = slot_now;

    // the entry in force at a resume, as the walk finds it
    if (phase_found) begin
      seg_run_d = rd_data_i.run;
    end

    // generator, held for a cycle while a commit, a cancel or a resume takes over
    if (!stall) begin
      unique case (gen_q)
        G_CYCLE: begin
          off_d         = '0;
          idx_d         = '0;
          eff_end_d     = 1'b0;
          front_fresh_d = 1'b1;
          front_ok_d    = 1'b1;
          cyc_len_d     = cycle_eff;
          span_d        = cycle_eff;
          gen_d         = G_READ;
          if (eff_valid && written_i && !joined_q) begin
            if (eff_rem_q <= gen_rem_q) begin
              gen_d = G_END;
              eff_end_d = 1'b1;
            end else if (eff_diff <= rem_t'(cycle_eff) + rem_t'(ext_eff)) begin
              cyc_len_d = off_t'(eff_diff);
              eff_end_d = 1'b1;
              if (eff_diff > rem_t'(cycle_eff)) begin
                span_d = off_t'(eff_diff);
              end
            end
          end
        end
        G_READ: begin
          if (!phase_busy) begin
            gen_d = G_DATA;
          end
        end
        G_DATA: begin
          seg_d.gates = entry.gates;
          seg_run_d   = active ? rd_data_i.run : '0;
          unique case (entry.op)
            GCL_SET_AND_HOLD: seg_d.hold = 1'b1;
            GCL_SET_AND_RELEASE: seg_d.hold = 1'b0;
            default: seg_d.hold = hold_q;
          endcase
          // the segment that reaches the nominal cycle end is the last, and a stretch
          // extends it to the effective time
          if (last_entry || off_t'(entry.interval) >= cycle_eff - off_q) begin
            seg_dur_d = span_q - off_q;
          end else begin
            seg_dur_d = off_t'(entry.interval);
          end
          gen_d = G_PUSH;
        end
        G_PUSH: begin
          if (room || (dur == '0 && !(diverge && dur_nom != '0))) begin
            push  = dur != '0;
            off_d = off_next;
            idx_d = idx_q + GCL_AW'(1);
            if (push) begin
              gen_rem_d = gen_rem_q - rem_t'(adv) + rem_t'(dur);
              hold_d = seg_q.hold;
              front_run_d = seg_run_q;
              front_fresh_d = 1'b0;
              front_ok_d = 1'b1;
            end
            cycle_end = last_entry || off_next >= cyc_len_q;
            gen_d = cycle_end ? G_END : G_READ;

            // the old list as if the cycle kept its own length, up to the end of this entry
            if (diverge) begin
              save         = 1'b1;
              save_nominal = dur_nom != '0;
              sv_gen_d     = G_PUSH;
              sv_rem_d     = gen_rem_q - rem_t'(adv) + rem_t'(dur_nom);
              sv_idx_d     = idx_q;
              sv_off_d     = off_q + dur_nom;
              sv_cyc_d     = cycle_eff;
              sv_seg_d     = seg_q;
              sv_seg_dur_d = '0;
              sv_seg_run_d = seg_run_q;
              sv_hold_d    = (dur_nom != '0) ? seg_q.hold : hold_q;
              if (dur_nom != '0) begin
                sv_front_run_d   = seg_run_q;
                sv_front_fresh_d = 1'b0;
                sv_front_ok_d    = 1'b1;
              end else begin
                sv_front_run_d   = front_run_q;
                sv_front_fresh_d = front_fresh_q;
                sv_front_ok_d    = front_ok_q;
              end
            end
          end
        end
        G_END: begin
          gen_d = G_CYCLE;
          if (eff_end_q) begin
            if (!sv_valid_q) begin
              save             = 1'b1;
              sv_gen_d         = G_CYCLE;
              sv_rem_d         = gen_rem_q - rem_t'(adv);
              sv_cyc_d         = cycle_eff;
              sv_hold_d        = hold_q;
              sv_front_run_d   = front_run_q;
              sv_front_fresh_d = front_fresh_q;
              sv_front_ok_d    = front_ok_q;
            end
            joined_d   = 1'b1;
            base_old_d = base_q;
            base_d     = commit_eff_i;
            bank_d     = !ver_i;
            len_d      = admin_cfg.gcl_len;
            cycle_d    = admin_cfg.cycle_time;
            ext_d      = admin_cfg.cycle_ext;
            hold_d     = 1'b0;
          end
        end
        default: begin
          // resume ready: build the rest of the entry in force at the resume time
          if (phase_ready) begin
            gen_d     = G_PUSH;
            idx_d     = phase_index;
            off_d     = phase_offset;
            seg_dur_d = phase_rest;
            seg_d     = '{valid: 1'b1, gates: phase_gates, hold: phase_hold, rem: '0};
            cyc_len_d = cycle_eff;
            span_d    = cycle_eff;
            eff_end_d = 1'b0;
          end
        end
      endcase
    end

    // A commit known late. What is built past the effective time is cut there, after the
    // old list is saved as built, or the current cycle is ended there when it falls inside.
    if (capture) begin
      captured_d = 1'b1;
      if (eff_rem_q < gen_rem_q) begin
        // A generator about to take the data of its read goes back to the read, because the
        // read port serves others before a cancel could restore it.
        if (!sv_valid_q) begin
          save             = 1'b1;
          sv_gen_d         = (gen_q == G_DATA) ? G_READ : gen_q;
          sv_rem_d         = gen_rem_q - rem_t'(adv);
          sv_idx_d         = idx_q;
          sv_off_d         = off_q;
          sv_cyc_d         = cyc_len_q;
          sv_seg_d         = seg_q;
          sv_seg_dur_d     = seg_dur_q;
          sv_seg_run_d     = seg_run_q;
          sv_hold_d        = hold_q;
          sv_front_run_d   = front_run_q;
          sv_front_fresh_d = front_fresh_q;
          sv_front_ok_d    = front_ok_q;
        end
        phase_abort = gen_q == G_RESUME;
        gen_rem_d   = eff_rem_q - rem_t'(adv);
        eff_end_d   = 1'b1;
        gen_d       = G_END;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot_q[slot].rem > eff_rem_q) begin
            slot_d[slot].rem = eff_rem_q - rem_t'(adv);
            if (slot > 0 && slot_q[slot-1].rem >= eff_rem_q) begin
              slot_d[slot].valid = 1'b0;
            end
          end
        end
      end else if (gen_q inside {G_READ, G_DATA, G_PUSH} && eff_from_cycle <= rem_t'(cyc_len_q)) begin
        cyc_len_d = off_t'(eff_from_cycle);
        eff_end_d = 1'b1;
      end
    end

    // pop both windows alike, then append
    slot_d = shift(slot_d, first_now);
    if (push) begin
      slot_d = append(slot_d, '{valid: 1'b1, gates: seg_q.gates, hold: seg_q.hold, rem: gen_rem_d});
    end
    shadow_d = shift(save ? slot_now : shadow_now, first_now);
    if (save_nominal) begin
      shadow_d =
          append(shadow_d, '{valid: 1'b1, gates: seg_q.gates, hold: seg_q.hold, rem: sv_rem_d});
    end
    if (save) begin
      sv_valid_d = 1'b1;
    end

    // a cancel takes the old list back from where the commit first changed it, or undoes a
    // cycle end that is decided but not built
    if (cancel) begin
      captured_d = 1'b0;
      eff_end_d  = 1'b0;
      sv_valid_d = 1'b0;
      if (joined_q) begin
        joined_d = 1'b0;
        bank_d   = ver_i;
        len_d    = oper_cfg.gcl_len;
        cycle_d  = oper_cfg.cycle_time;
        ext_d    = oper_cfg.cycle_ext;
        base_d   = base_old_q;
      end
      if (sv_valid_q) begin
        slot_d        = shadow_d;
        gen_d         = sv_gen_q;
        gen_rem_d     = sv_rem_now;
        idx_d         = sv_idx_q;
        off_d         = sv_off_q;
        cyc_len_d     = sv_cyc_q;
        span_d        = sv_cyc_q;
        seg_d         = sv_seg_q;
        seg_dur_d     = sv_seg_dur_q;
        seg_run_d     = sv_seg_run_q;
        hold_d        = sv_hold_q;
        held_d        = 1'b0;
        front_run_d   = sv_front_run_q;
        front_fresh_d = sv_front_fresh_q;
        front_ok_d    = sv_front_ok_q;
      end else if (eff_end_q) begin
        cyc_len_d = cycle_eff;
        span_d    = cycle_eff;
      end
    end

    // A step, a flip that finds a written list not joined, or a cancel too late to go back
    // holds the port's state and resumes the list at its phase after the lead.
    if (resume) begin
      use_new     = flip_i && written_i;
      use_old     = !flip_i && written_i && joined_q;
      captured_d  = 1'b0;
      eff_end_d   = 1'b0;
      sv_valid_d  = 1'b0;
      hold_d      = 1'b0;
      phase_abort = 1'b0;
      if (use_new) begin
        base_d  = commit_eff_i;
        bank_d  = !ver_i;
        len_d   = admin_cfg.gcl_len;
        cycle_d = admin_cfg.cycle_time;
        ext_d   = admin_cfg.cycle_ext;
      end else if (use_old) begin
        joined_d = 1'b0;
        base_d   = base_old_q;
        bank_d   = ver_i;
        len_d    = oper_cfg.gcl_len;
        cycle_d  = oper_cfg.cycle_time;
        ext_d    = oper_cfg.cycle_ext;
      end
      resume_active = (len_d != '0) && (cycle_d != '0);
      slot_d = '0;
      front_fresh_d = 1'b0;
      front_ok_d = 1'b0;
      if (resume_active) begin
        phase_start = 1'b1;
        held_d = 1'b1;
        slot_d[0] = '{
            valid: 1'b1,
            gates: held_q ? slot_q[0].gates : gate_o,
            hold: held_q ? slot_q[0].hold : hold_o,
            rem: rem_t'(resume_lead)
        };
        gen_rem_d = rem_t'(resume_lead);
        gen_d = G_RESUME;
      end else begin
        held_d = 1'b0;
        slot_d[0] = '{valid: 1'b1, gates: '1, hold: 1'b0, rem: rem_t'(IDLE_CYCLE)};
        gen_rem_d = rem_t'(IDLE_CYCLE);
        gen_d = G_CYCLE;
      end
    end

    // the flip turns an unwritten list over to the bank that became operational, whose
    // entries are equal to the ones it was running
    if (flip_i) begin
      if (!written_i) begin
        bank_d = !bank_q;
      end
      joined_d   = 1'b0;
      sv_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q           <= '0;
      gen_q            <= G_CYCLE;
      gen_rem_q        <= '0;
      bank_q           <= 1'b0;
      len_q            <= '0;
      cycle_q          <= '0;
      ext_q            <= '0;
      base_q           <= '0;
      base_old_q       <= '0;
      idx_q            <= '0;
      off_q            <= '0;
      cyc_len_q        <= '0;
      span_q           <= '0;
      eff_end_q        <= 1'b0;
      hold_q           <= 1'b0;
      joined_q         <= 1'b0;
      captured_q       <= 1'b0;
      held_q           <= 1'b0;
      seg_q            <= '0;
      seg_dur_q        <= '0;
      seg_run_q        <= '0;
      front_run_q      <= '0;
      front_fresh_q    <= 1'b0;
      front_ok_q       <= 1'b0;
      sv_valid_q       <= 1'b0;
      sv_gen_q         <= G_CYCLE;
      sv_rem_q         <= '0;
      sv_idx_q         <= '0;
      sv_off_q         <= '0;
      sv_cyc_q         <= '0;
      sv_seg_q         <= '0;
      sv_seg_dur_q     <= '0;
      sv_seg_run_q     <= '0;
      sv_hold_q        <= 1'b0;
      sv_front_run_q   <= '0;
      sv_front_fresh_q <= 1'b0;
      sv_front_ok_q    <= 1'b0;
      shadow_q         <= '0;
    end else begin
      slot_q           <= slot_d;
      gen_q            <= gen_d;
      gen_rem_q        <= gen_rem_d;
      bank_q           <= bank_d;
      len_q            <= len_d;
      cycle_q          <= cycle_d;
      ext_q            <= ext_d;
      base_q           <= base_d;
      base_old_q       <= base_old_d;
      idx_q            <= idx_d;
      off_q            <= off_d;
      cyc_len_q        <= cyc_len_d;
      span_q           <= span_d;
      eff_end_q        <= eff_end_d;
      hold_q           <= hold_d;
      joined_q         <= joined_d;
      captured_q       <= captured_d;
      held_q           <= held_d;
      seg_q            <= seg_d;
      seg_dur_q        <= seg_dur_d;
      seg_run_q        <= seg_run_d;
      front_run_q      <= front_run_d;
      front_fresh_q    <= front_fresh_d;
      front_ok_q       <= front_ok_d;
      sv_valid_q       <= sv_valid_d;
      sv_gen_q         <= sv_gen_d;
      sv_rem_q         <= sv_rem_d;
      sv_idx_q         <= sv_idx_d;
      sv_off_q         <= sv_off_d;
      sv_cyc_q         <= sv_cyc_d;
      sv_seg_q         <= sv_seg_d;
      sv_seg_dur_q     <= sv_seg_dur_d;
      sv_seg_run_q     <= sv_seg_run_d;
      sv_hold_q        <= sv_hold_d;
      sv_front_run_q   <= sv_front_run_d;
      sv_front_fresh_q <= sv_front_fresh_d;
      sv_front_ok_q    <= sv_front_ok_d;
      shadow_q         <= shadow_d;
    end
  end

  ct_gcl_phase #(
      .LEAD_W(LEAD_W)
  ) u_phase (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (phase_start),
      .abort_i  (phase_abort),
      .lead_i   (resume_lead),
      .now_i    (now_i),
      .base_i   (base_q),
      .cycle_i  (cycle_q),
      .len_i    (len_q),
      .rd_en_o  (phase_rd_en),
      .rd_addr_o(phase_rd_addr),
      .rd_data_i(rd_data_i.entry),
      .busy_o   (phase_busy),
      .found_o  (phase_found),
      .ready_o  (phase_ready),
      .index_o  (phase_index),
      .gates_o  (phase_gates),
      .hold_o   (phase_hold),
      .offset_o (phase_offset),
      .rest_o   (phase_rest)
  );

  // head runs of the list in force and of the admin list
  assign join_now = (gen_q == G_END) && eff_end_q && !stall;
  assign list_drop = !join_now && !(flip_i && !written_i)
      && (bank_d != bank_q || len_d != len_q || cycle_d != cycle_q);
  assign admin_want = commit_pending_i && written_i && !joined_q && eff_valid;
  assign admin_drop = !commit_pending_i || commit_cancel_i || flip_i;

  ct_gcl_head u_head (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .spare_i      (spare),
      .list_bank_i  (bank_q),
      .list_len_i   (len_q),
      .list_cycle_i (cycle_q),
      .list_drop_i  (list_drop),
      .list_join_i  (join_now),
      .admin_bank_i (!ver_i),
      .admin_len_i  (admin_cfg.gcl_len),
      .admin_cycle_i(admin_cfg.cycle_time),
      .admin_want_i (admin_want),
      .admin_drop_i (admin_drop),
      .rd_en_o      (head_rd_en),
      .rd_bank_o    (head_rd_bank),
      .rd_addr_o    (head_rd_addr),
      .rd_data_i    (rd_data_i),
      .head_ok_o    (head_ok),
      .head_o       (head_run),
      .head_full_o  (head_full),
      .admin_ok_o   (admin_ok),
      .admin_head_o (admin_run),
      .admin_full_o (admin_full)
  );

  // A commit of this list counts from the cycle its effective time is known, which is also
  // the cycle the builder captures it, and everything composed before is dropped then.
  assign pend_seen = commit_pending_i && written_i && !joined_q && eff_valid;
  assign pend_ready = pend_seen && captured_q;
  assign end_now = eff_end_q && !joined_q;

  assign far_kill = capture || cancel || resume;
  assign far_ready = front_ok_q && (gen_q != G_RESUME) && head_ok && (pend_seen == pend_ready)
      && (!end_now || pend_ready) && (!pend_ready || admin_ok);
  assign front_from = front_fresh_q ? head_run : front_run_q;

  ct_gcl_far #(
      .REM_W(REM_W),
      .OFF_W(OFF_W),
      .ADV_W(ADV_W)
  ) u_far (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .adv_i       (adv),
      .kill_i      (far_kill),
      .ready_i     (far_ready),
      .front_i     (gen_rem_q),
      .mid_i       (gen_q inside {G_READ, G_DATA, G_PUSH}),
      .offset_i    (off_q),
      .length_i    (cyc_len_q),
      .cycle_i     (cycle_eff),
      .eff_i       (eff_rem_q),
      .end_i       (end_now),
      .pend_i      (pend_ready),
      .run_i       (front_from),
      .head_i      (head_run),
      .head_full_i (head_full),
      .admin_head_i(admin_run),
      .admin_full_i(admin_full),
      .valid_o     (far_valid),
      .far_o       (far)
  );

  // gates at this cycle's now, closes and hold measured from the previous one
  ct_gcl_eval #(
      .SLOTS(SLOTS),
      .REM_W(REM_W),
      .TTC_W(TTC_W)
  ) u_eval (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .slots_i     (slot_q),
      .first_i     (first_now),
      .freeze_i    (phase_start),
      .blind_i     (blind),
      .far_valid_i (far_valid),
      .far_i       (far),
      .hold_adv_i  (oper_cfg.hold_adv),
      .rel_adv_i   (oper_cfg.rel_adv),
      .tc_preempt_i(tc_preempt_i),
      .busy_ns_i   (busy_ns_i),
      .gate_o      (gate_o),
      .ttc_o       (ttc_o),
      .gate_ahead_o(gate_ahead_o),
      .ttc_ahead_o (ttc_ahead_o),
      .hold_o      (hold_o)
  );

  // segments as they are built, for the longest window of each class
  assign seg_push_o = push;
  assign seg_gates_o = seg_q.gates;
  assign seg_dur_o = GCL_DUR_W'(dur);
  assign seg_first_o = off_q == '0;
  assign seg_last_o = cycle_end;
  assign list_resume_o = resume;
  assign list_join_o = join_now;

  `CT_ASSERT(a_slots_packed, slot_q[SLOTS-1].valid |-> slot_q[0].valid)
  `CT_ASSERT(a_window_kept, slot_q[0].valid |=> slot_q[0].valid)
  `CT_ASSERT(a_build_in_range, gen_rem_q <= REM_MAX)
  `CT_ASSERT(a_no_read_when_idle, gen_rd |-> active)
  `CT_ASSERT(a_walk_only_in_resume, phase_busy |-> (gen_q == G_RESUME))
  `CT_ASSERT(a_resume_has_phase, (gen_q == G_RESUME) |-> (phase_busy || phase_ready))
  `CT_ASSERT(a_joined_saved, joined_q |-> sv_valid_q)
  `CT_ASSERT(a_one_reader, !(head_rd_en && (gen_rd || phase_rd_en)))
  `CT_ASSERT(a_data_kept, head_rd_en |-> (gen_q != G_DATA))
  `CT_COVER(c_far_through_commit, far_valid && end_now)
  `CT_COVER(c_far_after_cancel, $past(cancel) && far_valid)
  `CT_ASSERT(
      a_cancel_in_hold,
      (cancel_resume && sv_gen_q == G_RESUME) |-> (sv_rem_now > 0 && sv_rem_now <= rem_t'(RESUME_LEAD_NS)))
  `CT_COVER(c_capture_cut, capture && eff_rem_q < gen_rem_q)
  `CT_COVER(c_stretch, diverge && cyc_len_q > cycle_eff)
  `CT_COVER(c_cancel_restore, cancel && sv_valid_q && !cancel_resume)
  `CT_COVER(c_cancel_resume, cancel_resume)
  `CT_COVER(c_cancel_in_hold, cancel_resume && sv_gen_q == G_RESUME)

  // commit paths of a written list
  `CT_COVER(
      c_commit_cut,
      (gen_q == G_CYCLE) && eff_valid && written_i && !joined_q && (eff_rem_q > gen_rem_q) && (eff_rem_q - gen_rem_q < rem_t'(cycle_eff)))
  `CT_COVER(c_cancel_before_join, commit_cancel_i && written_i && !joined_q)
  `CT_COVER(c_cancel_after_join, commit_cancel_i && written_i && joined_q)
  `CT_COVER(c_step_armed, time_step_i && commit_pending_i && written_i)
  `CT_COVER(c_step_in_check, time_step_i && commit_pending_i && written_i && check_busy_i)
  `CT_COVER(c_check_ends_stale, blind && $past(check_busy_i))
endmodule
