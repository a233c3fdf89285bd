module ct_tb_tx_bfm
  import ct_pkg::*;
  import ct_tb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic              clk_i,
    input  logic              ready_i,
    input  logic              hold_i,
    input  logic [BEAT_W-1:0] e_tdata_i,
    input  logic [KEEP_W-1:0] e_tkeep_i,
    input  logic              e_tlast_i,
    input  logic              e_tvalid_i,
    output logic              e_tready_o,
    input  logic [BEAT_W-1:0] p_tdata_i,
    input  logic [KEEP_W-1:0] p_tkeep_i,
    input  logic              p_tlast_i,
    input  logic              p_tvalid_i,
    output logic              p_tready_o
);

  localparam int unsigned EXPRESS = 0;
  localparam int unsigned PREEMPT = 1;
  localparam int unsigned STREAMS = 2;
  localparam int unsigned MIN_FRAGMENT = 64;
  localparam int unsigned FRAGMENT_OVERHEAD = PREAMBLE_BYTES + FCS_BYTES + IFG_BYTES;
  localparam int unsigned MAX_STALL = 200;

  logic e_grant_q;
  logic p_grant_q;

  ct_tb_frame frame[STREAMS];
  bit pending[STREAMS];
  logic [BEAT_W-1:0] pending_data[STREAMS];
  logic [KEEP_W-1:0] pending_keep[STREAMS];
  logic pending_last[STREAMS];
  int credit;
  int unsigned fragment_bytes;
  bit preempt_paused;
  int unsigned stall_cycles;
  logic [5:0] trace_last;

  // hold gates the preemptable ready in the same cycle, so no preemptable beat passes under hold
  assign e_tready_o = e_grant_q;
  assign p_tready_o = p_grant_q && !hold_i;

  initial begin
    e_grant_q = 1'b0;
    p_grant_q = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      frame[s]   = null;
      pending[s] = 1'b0;
    end
    credit = 0;
    fragment_bytes = 0;
    preempt_paused = 1'b0;
    stall_cycles = 0;
    trace_last = '0;
  end

  function automatic void take_beat(int unsigned stream, logic [BEAT_W-1:0] data,
                                    logic [KEEP_W-1:0] keep, logic last);
    int unsigned count;
    if (keep == '0 || (keep & (keep + 1'b1)) != '0) begin
      tb_error($sformatf("tx port %0d stream %0d: tkeep %02x not contiguous", PORT, stream, keep));
    end
    if (!last && keep != '1) begin
      tb_error($sformatf(
               "tx port %0d stream %0d: partial tkeep %02x before tlast", PORT, stream, keep));
    end
    if (frame[stream] == null) begin
      frame[stream] = new(PORT);
      frame[stream].stream = (stream == PREEMPT);
      frame[stream].first_cycle = cycle;
      frame[stream].first_time = ptp_now;
      if (stream == EXPRESS && frame[PREEMPT] != null) begin
        preempt_paused = 1'b1;
        preempt_count[PORT]++;
      end
    end
    count = 0;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (keep[i]) begin
        frame[stream].data.push_back(data[8*i+:8]);
        count++;
      end
    end
    if (!tx_full_rate[PORT]) credit -= int'(count * CREDIT_ONE);
    if (stream == PREEMPT) begin
      if (preempt_paused) begin
        preempt_paused = 1'b0;
        fragment_bytes = 0;
        if (!tx_full_rate[PORT]) credit -= int'(FRAGMENT_OVERHEAD * CREDIT_ONE);
      end
      fragment_bytes += count;
    end
    if (last) begin
      frame[stream].last_cycle = cycle;
      frame[stream].id = int'(frame_id(frame[stream].data));
      if (!tx_full_rate[PORT]) credit -= int'(frame_overhead(frame[stream].data.size()));
      tx_count[PORT][stream]++;
      tx_byte_count[PORT] += longint'(frame[stream].data.size());
      tx_seen[PORT].push_back(frame[stream]);
      frame[stream] = null;
      if (stream == PREEMPT) fragment_bytes = 0;
    end
    last_activity = cycle;
  endfunction

  function automatic void check_hold(int unsigned stream, logic valid, logic [BEAT_W-1:0] data,
                                     logic [KEEP_W-1:0] keep, logic last, logic taken);
    if (pending[stream]) begin
      if (!valid) begin
        tb_error($sformatf(
                 "tx port %0d stream %0d: tvalid dropped before the beat was taken", PORT, stream));
      end else if (data != pending_data[stream] || keep != pending_keep[stream] ||
                   last != pending_last[stream]) begin
        tb_error($sformatf(
                 "tx port %0d stream %0d: beat changed while waiting for tready", PORT, stream));
      end
    end
    pending[stream] = valid && !taken;
    pending_data[stream] = data;
    pending_keep[stream] = keep;
    pending_last[stream] = last;
  endfunction

  always @(posedge clk_i) begin
    logic e_take;
    logic p_take;
    logic can_take;
    logic express_waiting;
    logic e_grant;
    logic p_grant;

    if (PORT == tx_trace_port &&
        {e_tvalid_i, e_tready_o, p_tvalid_i, p_tready_o, hold_i, ready_i} != trace_last) begin
      trace_last = {e_tvalid_i, e_tready_o, p_tvalid_i, p_tready_o, hold_i, ready_i};
      $display("trace tx %0d cycle %0d: e valid %0d ready %0d, p valid %0d ready %0d, hold %0d",
               PORT, cycle, e_tvalid_i, e_tready_o, p_tvalid_i, p_tready_o, hold_i);
    end

    if (!ready_i) begin
      if (e_tvalid_i || p_tvalid_i)
        tb_error($sformatf("tx port %0d: tvalid while not ready", PORT));
      for (int s = 0; s < STREAMS; s++) begin
        if (frame[s] != null) tx_cut_count[PORT]++;
        frame[s]   = null;
        pending[s] = 1'b0;
      end
      fragment_bytes = 0;
      preempt_paused = 1'b0;
      e_grant_q <= 1'b0;
      p_grant_q <= 1'b0;
    end else begin
      if (e_tvalid_i || p_tvalid_i) last_activity = cycle;
      e_take = e_tvalid_i && e_tready_o;
      p_take = p_tvalid_i && p_tready_o;
      if (e_take && p_take && !tx_full_rate[PORT]) begin
        tb_error($sformatf("tx port %0d: two frames on the wire", PORT));
      end
      check_hold(EXPRESS, e_tvalid_i, e_tdata_i, e_tkeep_i, e_tlast_i, e_take);
      check_hold(PREEMPT, p_tvalid_i, p_tdata_i, p_tkeep_i, p_tlast_i, p_take);
      if (e_take) take_beat(EXPRESS, e_tdata_i, e_tkeep_i, e_tlast_i);
      if (p_take) take_beat(PREEMPT, p_tdata_i, p_tkeep_i, p_tlast_i);

      // pacing
      credit += int'(port_rate(port_speed[PORT]));
      if (credit > int'(BEAT_BYTES * CREDIT_ONE)) credit = BEAT_BYTES * CREDIT_ONE;
      can_take = (tx_full_rate[PORT] || credit >= 0) && (tx_backpressure_percent[PORT] == 0 ||
                                                          $urandom_range(99) >=
          tx_backpressure_percent[PORT]);

      if (stall_cycles > 0) begin
        stall_cycles--;
      end else if (frame[PREEMPT] != null && tx_preempt_stall_percent[PORT] != 0 && $urandom_range(
              99
          ) < tx_preempt_stall_percent[PORT]) begin
        stall_cycles = $urandom_range(MAX_STALL, 1);
      end

      // merge sublayer: express first, preemptable only at a fragment boundary
      express_waiting = e_tvalid_i && !(e_take && e_tlast_i);
      e_grant = 1'b0;
      p_grant = 1'b0;
      if (can_take) begin
        if (frame[EXPRESS] != null) begin
          e_grant = 1'b1;
        end else if (express_waiting && (frame[PREEMPT] == null ||
                                         fragment_bytes >= MIN_FRAGMENT)) begin
          e_grant = 1'b1;
        end else if (stall_cycles == 0) begin
          p_grant = 1'b1;
        end
      end

      // At full rate express tready stays high and preemptable tready is high while no express
      // frame is open, so both streams can take a beat in the same cycle. This pulls faster than
      // any line rate on purpose.
      if (tx_full_rate[PORT] && tx_backpressure_percent[PORT] == 0) begin
        e_grant = 1'b1;
        p_grant = frame[EXPRESS] == null;
      end
      e_grant_q <= e_grant;
      p_grant_q <= p_grant;
    end
  end

endmodule
