package ct_pkg;

  // constants are shared by every unit, and no unit uses all of them
  /* verilator lint_off UNUSEDPARAM */

  // ports and classes
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned NUM_TC = 8;
  localparam int unsigned TC_W = 3;
  localparam int unsigned NUM_QUEUES = NUM_PORTS * NUM_TC;
  localparam int unsigned NUM_CTX = 2 * NUM_PORTS;
  localparam int unsigned CTX_W = 4;

  // stream interface
  localparam int unsigned BEAT_W = 64;
  localparam int unsigned KEEP_W = 8;
  localparam int unsigned BEAT_BYTES = 8;

  // buffer
  localparam int unsigned CELL_BYTES = 64;
  localparam int unsigned CELL_W = 512;
  localparam int unsigned BEATS_PER_CELL = 8;
  localparam int unsigned NUM_CELLS = 4096;
  localparam int unsigned CELL_AW = 12;
  localparam int unsigned CELL_CNT_W = CELL_AW + 1;
  localparam int unsigned MAX_FRAME_BYTES = 2048;
  localparam int unsigned MIN_FRAME_BYTES = 14;
  localparam int unsigned MAX_FRAME_CELLS = MAX_FRAME_BYTES / CELL_BYTES;
  localparam int unsigned FRAME_CELLS_W = 6;
  localparam int unsigned LEN_W = 12;
  localparam int unsigned BUF_RD_LAT = 3;
  localparam int unsigned GATE_LAT = 2;

  // streams and tables
  localparam int unsigned NUM_STREAMS = 1024;
  localparam int unsigned STREAM_W = 10;
  localparam int unsigned SID_WAYS = 4;
  localparam int unsigned SID_ROWS = 512;
  localparam int unsigned SID_ROW_W = 9;
  localparam int unsigned SID_ENTRIES = SID_WAYS * SID_ROWS;
  localparam int unsigned SID_STASH = 8;
  localparam int unsigned SID_SLOT_W = 12;
  localparam int unsigned FDB_WAYS = 4;
  localparam int unsigned FDB_ROWS = 2048;
  localparam int unsigned FDB_ROW_W = 11;
  localparam int unsigned FDB_ENTRIES = FDB_WAYS * FDB_ROWS;
  localparam int unsigned FDB_SLOT_W = 13;
  localparam int unsigned FDB_AGE_W = 2;
  localparam int unsigned NUM_VLANS = 4096;
  localparam int unsigned VID_W = 12;
  localparam int unsigned NUM_GATES = 256;
  localparam int unsigned GATE_W = 8;
  localparam int unsigned GATE_POOL = 1024;
  localparam int unsigned NUM_METERS = 512;
  localparam int unsigned METER_W = 9;
  localparam int unsigned GCL_DEPTH = 256;
  localparam int unsigned GCL_AW = 8;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned METER_LAT = 3;
  localparam int unsigned RCVY_HIST = 32;
  localparam int unsigned RCVY_TICK_BIT = 16;

  // time
  localparam int unsigned PTP_W = 80;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned NS_PER_SECOND = 1_000_000_000;
  localparam int unsigned COMMIT_LEAD_NS = 4000;
  localparam int unsigned EGRESS_LEAD_CYCLES = 16;
  localparam int unsigned EGRESS_LEAD_NS = 256;
  localparam int unsigned GCL_RESTART_LEAD_NS = 1000;
  localparam int unsigned GUARD_MARGIN_NS = 16;
  localparam int unsigned GCL_LEN_W = GCL_AW + 1;
  localparam int unsigned GCL_DUR_W = 34;
  localparam int unsigned GCL_WIN_W = 20;
  localparam int unsigned HOLD_ADV_W = 12;

  // credit-based shapers: slopes in 2^-20 bit per ns, limits in bits, credit in 2^-20 bit
  localparam int unsigned NUM_SHAPERS = 2;
  localparam int unsigned CBS_SLOPE_W = 24;
  localparam int unsigned CBS_LIMIT_W = 20;
  localparam int unsigned CBS_FRAC_W = 20;
  localparam int unsigned CBS_CREDIT_W = 43;
  localparam int unsigned NUM_CLASS_CNT = 2 * NUM_TC;

  // register and table access
  localparam int unsigned APB_AW = 16;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned TBL_WORDS = 16;
  localparam int unsigned TBL_DATA_W = TBL_WORDS * 32;
  localparam int unsigned TBL_INDEX_W = 16;
  localparam int unsigned NUM_PORT_CNT = 22;
  localparam int unsigned CNT_W = 32;

  localparam logic [15:0] ETH_TPID_CTAG = 16'h8100;
  localparam logic [15:0] ETH_TPID_STAG = 16'h88a8;
  localparam logic [15:0] ETH_TYPE_RTAG = 16'hf1c1;
  localparam logic [15:0] ETH_TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_TYPE_IPV6 = 16'h86dd;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned RTAG_BYTES = 6;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [NUM_PORTS-1:0] port_mask_t;
  typedef logic [TC_W-1:0] tc_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [CELL_AW-1:0] cell_t;
  typedef logic [CELL_CNT_W-1:0] cell_cnt_t;
  typedef logic [FRAME_CELLS_W-1:0] frame_cells_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [VID_W-1:0] vid_t;
  typedef logic [2:0] pcp_t;
  typedef logic [47:0] mac_t;
  typedef logic [127:0] ip_addr_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [GATE_W-1:0] gate_t;
  typedef logic [METER_W-1:0] meter_t;
  typedef logic [CELL_W-1:0] cell_data_t;
  typedef logic [TBL_DATA_W-1:0] tbl_data_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // port speed, as seen by the guard band and the shapers
  typedef enum logic [1:0] {
    SPEED_10G  = 2'd0,
    SPEED_1G   = 2'd1,
    SPEED_100M = 2'd2,
    SPEED_2G5  = 2'd3
  } speed_e;

  // every frame-level drop has exactly one reason
  typedef enum logic [3:0] {
    DROP_NONE        = 4'd0,
    DROP_ABORTED     = 4'd1,
    DROP_MAC_ERROR   = 4'd2,
    DROP_LENGTH      = 4'd3,
    DROP_NO_BUFFER   = 4'd4,
    DROP_VLAN_FILTER = 4'd5,
    DROP_NO_DEST     = 4'd6,
    DROP_SDU         = 4'd7,
    DROP_GATE_CLOSED = 4'd8,
    DROP_METER_RED   = 4'd9,
    DROP_SEQ_DISCARD = 4'd10,
    DROP_QUEUE_FULL  = 4'd11,
    DROP_OVERRUN     = 4'd12
  } drop_reason_e;

  // per-port counter index, also the APB word offset within a port's counter block
  typedef enum logic [4:0] {
    CNT_RX_FRAMES        = 5'd0,
    CNT_RX_BYTES         = 5'd1,
    CNT_RX_PASSED        = 5'd2,
    CNT_DROP_ABORTED     = 5'd3,
    CNT_DROP_MAC_ERROR   = 5'd4,
    CNT_DROP_LENGTH      = 5'd5,
    CNT_DROP_NO_BUFFER   = 5'd6,
    CNT_DROP_VLAN_FILTER = 5'd7,
    CNT_DROP_NO_DEST     = 5'd8,
    CNT_DROP_SDU         = 5'd9,
    CNT_DROP_GATE_CLOSED = 5'd10,
    CNT_DROP_METER_RED   = 5'd11,
    CNT_DROP_SEQ_DISCARD = 5'd12,
    CNT_TX_ENQUEUED      = 5'd13,
    CNT_DROP_QUEUE_FULL  = 5'd14,
    CNT_DROP_OVERRUN     = 5'd15,
    CNT_TX_EXPRESS       = 5'd16,
    CNT_TX_PREEMPT       = 5'd17,
    CNT_TX_BYTES         = 5'd18,
    CNT_LEARN_FAIL       = 5'd19,
    CNT_RX_BYTES_HI      = 5'd20,
    CNT_TX_BYTES_HI      = 5'd21
  } port_cnt_e;

  // stream identification key types, in falling precedence; null and active destination
  // share the destination key and differ only by the stream's rewrite setting
  typedef enum logic [1:0] {
    SID_METHOD_IP     = 2'd0,
    SID_METHOD_DEST   = 2'd1,
    SID_METHOD_SOURCE = 2'd2
  } sid_method_e;

  // table access engine
  typedef enum logic [3:0] {
    TBL_NONE       = 4'd0,
    TBL_SID        = 4'd1,
    TBL_FDB        = 4'd2,
    TBL_VLAN       = 4'd3,
    TBL_STREAM     = 4'd4,
    TBL_GATE       = 4'd5,
    TBL_GATE_LIST  = 4'd6,
    TBL_METER      = 4'd7,
    TBL_RCVY       = 4'd8,
    TBL_GCL        = 4'd9,
    TBL_STREAM_CNT = 4'd10,
    TBL_RCVY_CNT   = 4'd11
  } tbl_id_e;

  typedef enum logic [2:0] {
    TOP_READ   = 3'd0,
    TOP_WRITE  = 3'd1,
    TOP_INSERT = 3'd2,
    TOP_DELETE = 3'd3,
    TOP_LOOKUP = 3'd4,
    TOP_FLUSH  = 3'd5
  } tbl_op_e;

  // units that own tables; ids without an owner go to the lookup stage, which answers TST_BAD_OP
  typedef enum logic [2:0] {
    TGT_LOOKUP = 3'd0,
    TGT_SCHED  = 3'd1,
    TGT_PSFP   = 3'd2,
    TGT_STATS  = 3'd3,
    TGT_FRER   = 3'd4
  } tbl_tgt_e;

  localparam int unsigned NUM_TBL_TGT = 5;

  function automatic tbl_tgt_e tbl_target(input tbl_id_e id);
    case (id)
      TBL_GCL: return TGT_SCHED;
      TBL_GATE, TBL_GATE_LIST, TBL_METER: return TGT_PSFP;
      TBL_STREAM_CNT: return TGT_STATS;
      TBL_RCVY, TBL_RCVY_CNT: return TGT_FRER;
      default: return TGT_LOOKUP;
    endcase
  endfunction

  typedef enum logic [2:0] {
    TST_OK        = 3'd0,
    TST_NOT_FOUND = 3'd1,
    TST_FULL      = 3'd2,
    TST_BAD_INDEX = 3'd3,
    TST_LOCKED    = 3'd4,
    TST_BAD_OP    = 3'd5
  } tbl_status_e;

  // view selects the admin (0) or operational (1) bank on reads; writes always go to admin
  typedef struct packed {
    tbl_id_e                tbl;
    tbl_op_e                op;
    logic                   view;
    logic [TBL_INDEX_W-1:0] index;
    tbl_data_t              data;
  } tbl_req_t;

  typedef struct packed {
    tbl_status_e            status;
    logic [TBL_INDEX_W-1:0] index;
    tbl_data_t              data;
  } tbl_rsp_t;

  // stream identification key, exact match on every field of its method
  typedef struct packed {
    sid_method_e method;
    mac_t        mac;
    vid_t        vid;
    logic        ipv6;
    ip_addr_t    src_ip;
    ip_addr_t    dst_ip;
    logic [5:0]  dscp;
    logic [7:0]  protocol;
    logic [15:0] src_port;
    logic [15:0] dst_port;
  } sid_key_t;

  // table entry formats, packed into TBL_DATA from bit 0
  typedef struct packed {
    stream_t  stream;
    sid_key_t key;
  } sid_entry_t;

  typedef struct packed {
    logic       is_static;
    port_mask_t ports;
    vid_t       vid;
    mac_t       mac;
  } fdb_entry_t;

  typedef struct packed {
    vid_t vid;
    mac_t mac;
  } fdb_key_t;

  // forwarding database slot. valid and ports are indexed by bank. Static entries use ports,
  // learned ones port and age.
  typedef struct packed {
    logic [1:0]                valid;
    logic                      is_static;
    port_t                     port;
    logic [FDB_AGE_W-1:0]      age;
    logic [1:0][NUM_PORTS-1:0] ports;
    fdb_key_t                  key;
  } fdb_row_t;

  typedef struct packed {
    port_mask_t untagged;
    port_mask_t member;
  } vlan_entry_t;

  typedef struct packed {
    port_mask_t rtag_ports;
    port_mask_t split_ports;
    logic       split_en;
    logic       seq_rcvy_en;
    logic       seq_gen_en;
    pcp_t       rw_pcp;
    vid_t       rw_vid;
    mac_t       rw_da;
    logic       rewrite_en;
    meter_t     meter;
    logic       meter_en;
    gate_t      gate;
    logic       gate_en;
    logic       oversize_block_en;
    len_t       max_sdu;
  } stream_cfg_t;

  // gate control list entry, one per port and index, in TBL_GCL
  typedef enum logic [1:0] {
    GCL_SET_GATES       = 2'd0,
    GCL_SET_AND_HOLD    = 2'd1,
    GCL_SET_AND_RELEASE = 2'd2,
    GCL_RESERVED        = 2'd3
  } gcl_op_e;

  typedef struct packed {
    gcl_op_e           op;
    logic [NUM_TC-1:0] gates;
    logic [31:0]       interval;
  } gcl_entry_t;

  // An entry is stored with the open run that follows it for each class, found by the list
  // check at ARM, so the close of a class beyond the engine's window needs no search.
  localparam int unsigned GCL_RUN_W = 18;
  typedef logic [GCL_RUN_W-1:0] gcl_run_t;

  typedef struct packed {
    gcl_run_t [NUM_TC-1:0] run;
    gcl_entry_t            entry;
  } gcl_word_t;

  // list and hold registers of a port, banked like port_cfg_t
  typedef struct packed {
    logic [GCL_LEN_W-1:0]  gcl_len;
    logic [31:0]           cycle_time;
    logic [31:0]           cycle_ext;
    logic [HOLD_ADV_W-1:0] hold_adv;
    logic [HOLD_ADV_W-1:0] rel_adv;
  } sched_cfg_t;

  // one credit-based shaper of a port
  typedef struct packed {
    logic                   enable;
    logic [TC_W-1:0]        tc;
    logic [CBS_SLOPE_W-1:0] idle_slope;
    logic [CBS_SLOPE_W-1:0] send_slope;
    logic [CBS_LIMIT_W-1:0] hi_credit;
    logic [CBS_LIMIT_W-1:0] lo_credit;
  } cbs_cfg_t;

  // per-class scheduling registers of a port, banked like port_cfg_t
  typedef struct packed {
    cbs_cfg_t [NUM_SHAPERS-1:0] shaper;
    len_t [NUM_TC-1:0]          max_sdu;
  } class_cfg_t;

  // registers of a port's block, decoded from the offset
  typedef enum logic [4:0] {
    PORT_REG_NONE,
    PORT_REG_VLAN,
    PORT_REG_SPEED,
    PORT_REG_PRIO_MAP,
    PORT_REG_PREEMPT,
    PORT_REG_QUEUE_LIMIT,
    PORT_REG_LIMIT,
    PORT_REG_GCL_LEN,
    PORT_REG_CYCLE_TIME,
    PORT_REG_CYCLE_EXT,
    PORT_REG_HOLD_ADV,
    PORT_REG_REL_ADV,
    PORT_REG_CBS_CTRL,
    PORT_REG_MAX_SDU,
    PORT_REG_CBS_IDLE,
    PORT_REG_CBS_SEND,
    PORT_REG_CBS_HI,
    PORT_REG_CBS_LO
  } port_reg_e;

  // layout of PORT_CBS_CTRL
  typedef struct packed {
    logic [16:0] reserved_hi;
    tc_t         tc1;
    logic [2:0]  reserved_en1;
    logic        enable1;
    logic        reserved_tc0;
    tc_t         tc0;
    logic [2:0]  reserved_en0;
    logic        enable0;
  } cbs_ctrl_reg_t;

  // layout of PORT_VLAN
  typedef struct packed {
    logic [13:0] reserved_hi;
    logic        learn_en;
    logic        vlan_filter_en;
    logic        reserved_lo;
    pcp_t        default_pcp;
    vid_t        pvid;
  } port_vlan_reg_t;

  // recovery parameters of one stream (TBL_RCVY); periods and timeouts count sweep ticks
  typedef struct packed {
    logic [3:0]  latent_paths;
    logic        latent_en;
    logic        take_no_seq;
    logic [5:0]  hist_len;
    logic        match_alg;
    logic [15:0] latent_reset_period;
    logic [15:0] latent_period;
    logic [15:0] latent_diff;
    logic [15:0] reset_ticks;
  } rcvy_cfg_t;

  // recovery counters and the generation counter of one stream (TBL_RCVY_CNT)
  typedef struct packed {
    seq_t gen_seq;
    cnt_t latent_resets;
    cnt_t resets;
    cnt_t tagless;
    cnt_t lost;
    cnt_t rogue;
    cnt_t out_of_order;
    cnt_t discarded;
    cnt_t passed;
  } rcvy_cnt_t;

  // one sequence recovery state; a stream has two, selected by the frame's version
  typedef struct packed {
    logic                 take_any;
    seq_t                 rseq;
    logic [RCVY_HIST-1:0] hist;
    logic [15:0]          reset_left;
    logic [15:0]          test_left;
    logic [15:0]          lat_reset_left;
    logic signed [15:0]   lat_diff;
  } rcvy_state_t;

  // recovery step of a frame, from the decision pipeline
  typedef struct packed {
    logic    ver;
    stream_t stream;
    logic    gen;
    logic    has_rtag;
    seq_t    seq;
  } rcvy_req_t;

  // operation on the recovery tables: a frame or a visit of the timer sweep
  typedef struct packed {
    logic    sweep;
    logic    slot;
    logic    bank;
    stream_t stream;
    logic    gen;
    logic    has_rtag;
    seq_t    seq;
  } rcvy_op_t;

  // counter and accumulator updates of one operation, applied a stage after the state
  typedef struct packed {
    logic                 passed;
    logic                 discarded;
    logic                 out_of_order;
    logic                 rogue;
    logic                 tagless;
    logic                 resets;
    logic                 latent_resets;
    logic                 gen;
    logic [RCVY_HIST-1:0] lost;
    logic                 lat_clear;
    logic signed [4:0]    lat_add;
  } rcvy_ev_t;

  // operational configuration
  typedef struct packed {
    logic [NUM_TC-1:0][TC_W-1:0] prio_map;
    logic [NUM_TC-1:0]           tc_preempt;
    cell_cnt_t                   queue_limit;
    cell_cnt_t                   port_limit;
    speed_e                      speed;
    logic                        learn_en;
    logic                        vlan_filter_en;
    pcp_t                        default_pcp;
    vid_t                        pvid;
  } port_cfg_t;

  typedef struct packed {
    logic [31:0] age_period;
    logic        age_en;
    len_t        max_frame_len;
  } glob_cfg_t;

  // beat of an AXI4-Stream port
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              user;
  } beat_t;

  // lookup request from a port front end: one L2 request then one IP request per frame
  typedef enum logic {
    LKP_L2 = 1'b0,
    LKP_IP = 1'b1
  } lkp_kind_e;

  typedef struct packed {
    lkp_kind_e   kind;
    logic        ver;
    time_t       first_time;
    mac_t        da;
    mac_t        sa;
    logic        tag_seen;
    vid_t        vid;
    pcp_t        pcp;
    logic        dei;
    logic        ip_valid;
    logic        ipv6;
    ip_addr_t    src_ip;
    ip_addr_t    dst_ip;
    logic [5:0]  dscp;
    logic [7:0]  protocol;
    logic        l4_valid;
    logic [15:0] src_port;
    logic [15:0] dst_port;
  } lkp_req_t;

  // classification record returned to the front end of the ingress port
  typedef struct packed {
    logic        stream_valid;
    stream_t     stream;
    sid_method_e method;
    stream_cfg_t scfg;
    logic        gate_open;
    logic        ipv_valid;
    pcp_t        ipv;
    logic        da_hit;
    port_mask_t  da_ports;
    logic        sa_hit;
    port_mask_t  sa_ports;
    vlan_entry_t vlan;
    vid_t        vid;
    pcp_t        pcp;
    logic        dei;
  } class_t;

  // frame record from front end to decision pipeline, sent once its classification is back
  typedef struct packed {
    port_t        port;
    logic         ver;
    cell_t        head;
    cell_t        tail;
    frame_cells_t cells;
    len_t         length;
    logic         tagged_in;
    logic         rtag_in;
    seq_t         rtag_seq;
    mac_t         sa;
    class_t       cls;
  } frame_rec_t;

  // what every copy of a frame needs, stored in the frame table by head cell
  typedef struct packed {
    logic         ver;
    stream_t      stream;
    logic         stream_valid;
    seq_t         seq;
    port_mask_t   rtag_out;
    mac_t         rw_da;
    logic         rewrite_da;
    logic         dei;
    pcp_t         pcp;
    vid_t         vid;
    port_mask_t   untag;
    logic         rtag_in;
    logic         tagged_in;
    frame_cells_t cells;
    cell_t        tail;
    len_t         length;
  } frame_info_t;

  // enqueue request from decision pipeline to queue manager; an empty dest frees the frame
  typedef struct packed {
    port_t                          src_port;
    cell_t                          head;
    port_mask_t                     dest;
    logic [NUM_PORTS-1:0][TC_W-1:0] tc;
    frame_info_t                    info;
  } enq_req_t;

  // a cell write from a front end, with its pre-allocated successor
  typedef struct packed {
    cell_t      addr;
    cell_t      next;
    cell_data_t data;
  } cell_wr_t;

  // a chain handed back to the free list in one splice
  typedef struct packed {
    cell_t        head;
    cell_t        tail;
    frame_cells_t cells;
  } free_req_t;

  // head cache of one queue, as seen by its port scheduler
  typedef struct packed {
    logic  valid;
    cell_t head;
    len_t  egress_len;
  } qhead_t;

  // dequeue request from a scheduler; stream 0 is express, 1 preemptable. A discard takes
  // the head off its queue and frees it without a response.
  typedef struct packed {
    logic discard;
    tc_t  tc;
    logic stream;
  } deq_req_t;

  // frame handed to an egress context
  typedef struct packed {
    logic        stream;
    cell_t       head;
    len_t        egress_len;
    frame_info_t info;
  } deq_rsp_t;

  // learning request for a frame that passed; refresh marks an SA already known on that port,
  // which only renews the age and may be dropped under load without counting a failure
  typedef struct packed {
    logic  refresh;
    port_t port;
    vid_t  vid;
    mac_t  sa;
  } learn_req_t;

  // time and commit state that the stream gate schedules follow
  typedef struct packed {
    time_t now;
    logic  ver;
    logic  flip;
    logic  commit_pending;
    time_t commit_eff;
    logic  time_step;
  } sched_ctx_t;

  // stream gate state at a frame's first-byte time
  typedef struct packed {
    logic open;
    logic ipv_valid;
    pcp_t ipv;
  } gate_state_t;

  // stream gate and its list entries, meter parameters and per-stream counters
  typedef struct packed {
    logic [31:0] cycle_ext;
    logic [31:0] cycle_time;
    logic [9:0]  count;
    logic [9:0]  start;
    gate_state_t state;
  } gate_entry_t;

  typedef struct packed {
    logic [31:0] interval;
    gate_state_t state;
  } gate_list_entry_t;

  // what a gate query needs: the state before t1, from t1, and from t2
  typedef struct packed {
    gate_state_t s0;
    time_t       t1;
    gate_state_t s1;
    time_t       t2;
    gate_state_t s2;
  } gate_view_t;

  typedef struct packed {
    logic        mark_red_en;
    logic        drop_yellow;
    logic        color_aware;
    logic        coupling;
    logic [19:0] ebs;
    logic [19:0] cbs;
    logic [23:0] eir;
    logic [23:0] cir;
  } meter_entry_t;

  typedef struct packed {
    cnt_t red;
    cnt_t not_passing_sdu;
    cnt_t passing_sdu;
    cnt_t not_passing;
    cnt_t passing;
    cnt_t matching;
  } stream_cnt_t;

  // meter request from the decision pipeline, in decision order
  typedef struct packed {
    logic   ver;
    meter_t meter;
    len_t   length;
    logic   dei;
  } meter_req_t;

  // meter outcome of one frame; yellow frames leave with DEI set
  typedef struct packed {
    logic drop;
    logic yellow;
  } meter_res_t;

  // stream filter outcome of one frame that has a stream, for the per-stream counters
  typedef struct packed {
    stream_t stream;
    logic    sdu_fail;
    logic    gate_fail;
    logic    meter_red;
  } psfp_ev_t;

  // completion of one copy by an egress context
  typedef struct packed {
    cell_t        head;
    cell_t        tail;
    frame_cells_t cells;
  } done_t;

  // drop event for the statistics block
  typedef struct packed {
    port_t        port;
    drop_reason_e reason;
  } drop_ev_t;

  // bytes of a copy on the wire of one egress port after its edits, without FCS
  // only the edit fields of the record matter here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic len_t copy_len(input frame_info_t info, input port_t port);
    len_t length;
    length = info.length;
    if (info.tagged_in && info.untag[port]) begin
      length = length - len_t'(VLAN_TAG_BYTES);
    end else if (!info.tagged_in && !info.untag[port]) begin
      length = length + len_t'(VLAN_TAG_BYTES);
    end
    if (info.rtag_in && !info.rtag_out[port]) begin
      length = length - len_t'(RTAG_BYTES);
    end else if (!info.rtag_in && info.rtag_out[port]) begin
      length = length + len_t'(RTAG_BYTES);
    end
    return length;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // wire time in ns at the port speed: minimum frame, FCS, preamble, delimiter and gap
  localparam int unsigned WIRE_NS_W = 19;
  localparam int unsigned WIRE_OVERHEAD_BYTES = 24;
  localparam int unsigned WIRE_MIN_BYTES = 60;

  // a fifth is taken as a multiply by 52429 / 2^18, which is exact below 2^18
  // wire time without the minimum frame size, also for the rest of a frame in progress
  function automatic logic [WIRE_NS_W-1:0] wire_ns_unpadded(input len_t length,
                                                            input speed_e speed);
    logic [LEN_W:0] bytes;
    logic [17:0] scaled;
    logic [34:0] product;
    bytes   = (LEN_W + 1)'(length) + (LEN_W + 1)'(WIRE_OVERHEAD_BYTES);
    scaled  = (speed == SPEED_10G) ? (18'(bytes) << 2) + 18'd4 : (18'(bytes) << 4) + 18'd4;
    product = 35'(scaled) * 35'd52429;
    case (speed)
      SPEED_1G: return WIRE_NS_W'(bytes) << 3;
      SPEED_100M: return (WIRE_NS_W'(bytes) << 6) + (WIRE_NS_W'(bytes) << 4);
      default: return WIRE_NS_W'(product >> 18);
    endcase
  endfunction

  function automatic logic [WIRE_NS_W-1:0] wire_ns(input len_t length, input speed_e speed);
    return wire_ns_unpadded((length < len_t'(WIRE_MIN_BYTES)) ? len_t'(WIRE_MIN_BYTES) : length,
                            speed);
  endfunction

  function automatic gate_state_t gate_state_at(input gate_view_t view, input time_t at);
    if (at < view.t1) begin
      return view.s0;
    end else if (at < view.t2) begin
      return view.s1;
    end
    return view.s2;
  endfunction

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

endpackage
