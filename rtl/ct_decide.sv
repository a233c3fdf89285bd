`include "ct_assert.svh"

module ct_decide
  import ct_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input port_cfg_t [NUM_PORTS-1:0]                port_cfg_i,
    input port_cfg_t [          1:0][NUM_PORTS-1:0] port_cfg_bank_i,

    input  logic       [NUM_PORTS-1:0] rec_valid_i,
    input  frame_rec_t [NUM_PORTS-1:0] rec_i,
    output logic       [NUM_PORTS-1:0] rec_ready_o,

    output logic     enq_valid_o,
    output enq_req_t enq_o,
    input  logic     enq_ready_i,

    output logic       learn_valid_o,
    output learn_req_t learn_o,

    // meters move in step with this pipeline
    output logic       meter_advance_o,
    output logic       meter_req_valid_o,
    output meter_req_t meter_req_o,
    // the meter result joins the decision once the meters are built
    /* verilator lint_off UNUSEDSIGNAL */
    input  meter_res_t meter_res_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     psfp_ev_valid_o,
    output psfp_ev_t psfp_ev_o,

    output logic           drop_valid_o,
    output drop_ev_t       drop_o,
    output logic           pass_valid_o,
    output port_t          pass_port_o,
    output logic     [1:0] ver_busy_o
);

  localparam int unsigned MAC_GROUP_BIT = 40;

  typedef struct packed {
    frame_rec_t   rec;
    drop_reason_e reason;
    port_mask_t   dest;
  } stage_t;

  logic advance;

  // deadline arbiter: 10G ports first, round robin within each speed group
  logic [NUM_PORTS-1:0] fast_ports;
  logic [NUM_PORTS-1:0] fast_req;
  logic [NUM_PORTS-1:0] slow_req;
  logic [NUM_PORTS-1:0] grant;
  port_t rr_q;
  port_t grant_port;
  logic grant_any;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_speed
    assign fast_ports[port] = (port_cfg_i[port].speed == SPEED_10G);
  end

  assign fast_req = rec_valid_i & fast_ports;
  assign slow_req = rec_valid_i & ~fast_ports;

  function automatic port_t rr_pick(input logic [NUM_PORTS-1:0] req, input port_t start);
    port_t pick;
    pick = start;
    for (int offset = NUM_PORTS - 1; offset >= 0; offset--) begin
      if (req[PORT_W'(32'(start)+offset)]) begin
        pick = PORT_W'(32'(start) + offset);
      end
    end
    return pick;
  endfunction

  always_comb begin
    grant_any  = |rec_valid_i;
    grant_port = (fast_req != '0) ? rr_pick(fast_req, rr_q) : rr_pick(slow_req, rr_q);
    grant      = '0;
    if (grant_any && advance) begin
      grant[grant_port] = 1'b1;
    end
  end

  assign rec_ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
    end else if (grant_any && advance) begin
      rr_q <= grant_port + 1'b1;
    end
  end

  // pipeline registers
  logic s1_valid_q, s2_valid_q, s3_valid_q;
  frame_rec_t s1_rec_q;
  stage_t s2_q;
  enq_req_t s3_enq_q;
  drop_reason_e s3_reason_q;
  logic s3_learn_q;
  learn_req_t s3_learn_req_q;

  assign advance = !s3_valid_q || enq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= grant_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && grant_any) begin
      s1_rec_q <= rec_i[grant_port];
    end
  end

  // filter, gate, meter and sequence checks, then the destination set
  frame_rec_t s1_rec;
  // the record carries fields that only later stages read
  /* verilator lint_off UNUSEDSIGNAL */
  class_t s1_cls;
  drop_reason_e s1_reason;
  port_mask_t s1_base;
  port_mask_t s1_dest;
  logic s1_stream_active;

  assign s1_rec = s1_rec_q;
  assign s1_cls = s1_rec_q.cls;
  assign s1_stream_active = s1_cls.stream_valid;

  always_comb begin
    s1_base = s1_cls.da_hit ? s1_cls.da_ports : s1_cls.vlan.member;
    if (s1_stream_active && s1_cls.scfg.split_en) begin
      s1_base = s1_cls.scfg.split_ports;
    end
    s1_dest = s1_base & s1_cls.vlan.member;
    s1_dest[s1_rec.port] = 1'b0;
  end

  always_comb begin
    s1_reason = DROP_NONE;
    if (port_cfg_bank_i[s1_rec.ver][s1_rec.port].vlan_filter_en
        && !s1_cls.vlan.member[s1_rec.port]) begin
      s1_reason = DROP_VLAN_FILTER;
    end else if (s1_stream_active && (s1_cls.scfg.max_sdu != '0)
                 && (s1_rec.length > s1_cls.scfg.max_sdu)) begin
      s1_reason = DROP_SDU;
    end else if (s1_stream_active && s1_cls.scfg.gate_en && !s1_cls.gate_open) begin
      s1_reason = DROP_GATE_CLOSED;
    end else if (s1_dest == '0) begin
      s1_reason = DROP_NO_DEST;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) begin
      s2_q.rec    <= s1_rec;
      s2_q.reason <= s1_reason;
      s2_q.dest   <= (s1_reason == DROP_NONE) ? s1_dest : '0;
    end
  end

  // class per egress port and the edits bound at first byte
  class_t s2_cls;
  /* verilator lint_on UNUSEDSIGNAL */
  pcp_t s2_queue_pcp;
  enq_req_t s2_enq;
  logic s2_learn;

  assign s2_cls = s2_q.rec.cls;
  assign s2_queue_pcp = s2_cls.ipv_valid ? s2_cls.ipv : s2_cls.pcp;

  always_comb begin
    s2_enq = '0;
    s2_enq.src_port = s2_q.rec.port;
    s2_enq.head = s2_q.rec.head;
    s2_enq.dest = s2_q.dest;
    for (int port = 0; port < NUM_PORTS; port++) begin
      s2_enq.tc[port] = port_cfg_bank_i[s2_q.rec.ver][port].prio_map[s2_queue_pcp];
    end

    s2_enq.info.ver = s2_q.rec.ver;
    s2_enq.info.stream = s2_cls.stream;
    s2_enq.info.stream_valid = s2_cls.stream_valid;
    s2_enq.info.seq = s2_q.rec.rtag_seq;
    s2_enq.info.rtag_in = s2_q.rec.rtag_in;
    s2_enq.info.tagged_in = s2_q.rec.tagged_in;
    s2_enq.info.untag = s2_cls.vlan.untagged;
    s2_enq.info.dei = s2_cls.dei;
    s2_enq.info.cells = s2_q.rec.cells;
    s2_enq.info.tail = s2_q.rec.tail;
    s2_enq.info.length = s2_q.rec.length;

    // frames outside a stream keep an R-TAG they arrived with
    s2_enq.info.rtag_out = s2_q.rec.rtag_in ? '1 : '0;
    s2_enq.info.vid = s2_cls.vid;
    s2_enq.info.pcp = s2_cls.pcp;
    s2_enq.info.rewrite_da = 1'b0;
    s2_enq.info.rw_da = '0;
    if (s2_cls.stream_valid) begin
      s2_enq.info.rtag_out = s2_cls.scfg.rtag_ports;
      if (s2_cls.scfg.rewrite_en) begin
        s2_enq.info.rewrite_da = 1'b1;
        s2_enq.info.rw_da = s2_cls.scfg.rw_da;
        s2_enq.info.vid = s2_cls.scfg.rw_vid;
        s2_enq.info.pcp = s2_cls.scfg.rw_pcp;
      end
    end
  end

  assign s2_learn = (s2_q.reason == DROP_NONE) && port_cfg_bank_i[s2_q.rec.ver][s2_q.rec.port].learn_en
                  && !s2_q.rec.sa[MAC_GROUP_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s2_valid_q) begin
      s3_enq_q <= s2_enq;
      s3_reason_q <= s2_q.reason;
      s3_learn_q <= s2_learn;
      s3_learn_req_q.refresh <= s2_cls.sa_hit && (s2_cls.sa_ports == port_mask_t'(1) << s2_q.rec.port);
      s3_learn_req_q.port <= s2_q.rec.port;
      s3_learn_req_q.vid <= s2_cls.vid;
      s3_learn_req_q.sa <= s2_q.rec.sa;
    end
  end

  // meter request for frames that passed the filter and the gate
  assign meter_advance_o = advance;
  assign meter_req_valid_o = advance && s1_valid_q && s1_stream_active && s1_cls.scfg.meter_en
                           && !(s1_reason inside {DROP_VLAN_FILTER, DROP_SDU, DROP_GATE_CLOSED});
  assign meter_req_o.ver = s1_rec.ver;
  assign meter_req_o.meter = s1_cls.scfg.meter;
  assign meter_req_o.length = s1_rec.length;
  assign meter_req_o.dei = s1_cls.dei;

  // stream filter outcome, once per frame with a stream
  assign psfp_ev_valid_o = advance && s1_valid_q && s1_stream_active
                         && (s1_reason != DROP_VLAN_FILTER);
  assign psfp_ev_o.stream = s1_cls.stream;
  assign psfp_ev_o.sdu_fail = (s1_reason == DROP_SDU);
  assign psfp_ev_o.gate_fail = (s1_reason == DROP_GATE_CLOSED);
  assign psfp_ev_o.meter_red = 1'b0;

  // hand over, one record per accepted enqueue
  logic s3_fire;

  assign s3_fire = s3_valid_q && enq_ready_i;
  assign enq_valid_o = s3_valid_q;
  assign enq_o = s3_enq_q;

  assign drop_valid_o = s3_fire && (s3_reason_q != DROP_NONE);
  assign drop_o.port = s3_enq_q.src_port;
  assign drop_o.reason = s3_reason_q;
  assign pass_valid_o = s3_fire && (s3_reason_q == DROP_NONE);
  assign pass_port_o = s3_enq_q.src_port;
  assign learn_valid_o = s3_fire && s3_learn_q;
  assign learn_o = s3_learn_req_q;

  assign ver_busy_o[0] = (s1_valid_q && !s1_rec_q.ver) || (s2_valid_q && !s2_q.rec.ver)
                       || (s3_valid_q && !s3_enq_q.info.ver);
  assign ver_busy_o[1] = (s1_valid_q && s1_rec_q.ver) || (s2_valid_q && s2_q.rec.ver)
                       || (s3_valid_q && s3_enq_q.info.ver);

  `CT_ASSERT(a_one_grant, $onehot0(rec_ready_o))
  `CT_ASSERT(a_grant_valid, (rec_ready_o & ~rec_valid_i) == '0)
  `CT_ASSERT_HOLD(a_enq_hold, enq_valid_o, enq_ready_i, enq_o)
  `CT_ASSERT(a_pass_has_dest, pass_valid_o |-> (enq_o.dest != '0))
  `CT_ASSERT(a_drop_no_dest, drop_valid_o |-> (enq_o.dest == '0))
  `CT_ASSERT(a_no_self_copy, enq_valid_o |-> !enq_o.dest[enq_o.src_port])

endmodule
