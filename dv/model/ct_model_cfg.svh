typedef logic [VID_W+47:0] fdb_key_t;

localparam len_t MODEL_MAX_FRAME_RESET = len_t'(1522);
localparam int unsigned MODEL_QUEUE_LIMIT_RESET = 512;
localparam int unsigned MODEL_PORT_LIMIT_RESET = 1536;
localparam int unsigned MODEL_NUM_10G = 2;

function automatic fdb_key_t fdb_key(mac_t mac, vid_t vid);
  return {vid, mac};
endfunction

// one view (admin or operational) of every banked register and table
class ct_model_cfg;
  port_cfg_t   port          [  NUM_PORTS];
  len_t        max_frame_len;
  vlan_entry_t vlan          [  NUM_VLANS];
  stream_cfg_t stream        [NUM_STREAMS];
  stream_t     sid           [  sid_key_t];
  port_mask_t  fdb           [  fdb_key_t];
  sched_cfg_t  sched         [  NUM_PORTS];
  gcl_entry_t  gcl           [  NUM_PORTS] [GCL_DEPTH];
  class_cfg_t  cls           [  NUM_PORTS];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (port[p]) begin
      port[p]             = '0;
      port[p].pvid        = vid_t'(1);
      port[p].learn_en    = 1'b1;
      port[p].speed       = (p < MODEL_NUM_10G) ? SPEED_10G : SPEED_1G;
      port[p].queue_limit = cell_cnt_t'(MODEL_QUEUE_LIMIT_RESET);
      port[p].port_limit  = cell_cnt_t'(MODEL_PORT_LIMIT_RESET);
      for (int i = 0; i < NUM_TC; i++) port[p].prio_map[i] = tc_t'(i);
    end
    max_frame_len = MODEL_MAX_FRAME_RESET;
    foreach (vlan[v]) vlan[v] = '0;
    vlan[1] = '{untagged: '1, member: '1};
    foreach (stream[s]) stream[s] = '0;
    sid.delete();
    fdb.delete();
    foreach (sched[p]) sched[p] = '0;
    foreach (gcl[p, i]) gcl[p][i] = '0;
    foreach (cls[p]) cls[p] = '0;
  endfunction

  function ct_model_cfg copy();
    ct_model_cfg c;
    c               = new();
    c.port          = port;
    c.max_frame_len = max_frame_len;
    c.vlan          = vlan;
    c.stream        = stream;
    c.sid           = sid;
    c.fdb           = fdb;
    c.sched         = sched;
    c.gcl           = gcl;
    c.cls           = cls;
    return c;
  endfunction

endclass
