// Static inserts into a forwarding database whose candidate slots are taken. Four learned
// addresses fill every candidate slot of a new key, and three of them have free slots in
// other ways, so the insert must relocate one and succeed. Four static entries fill the
// slots of a second key, and its insert must end with TST_FULL and change nothing. The slots
// are computed from the hash of the specification.
localparam int unsigned FDB_KEY_BITS = $bits(vid_t) + $bits(mac_t);
localparam logic [31:0] FDB_SEEDS[FDB_WAYS] = '{
    32'h9b05688c,
    32'h510e527f,
    32'ha54ff53a,
    32'h3c6ef372
};

typedef logic [FDB_KEY_BITS-1:0] fdb_bits_t;
typedef logic [FDB_WAYS-1:0][FDB_ROW_W-1:0] fdb_rows_t;

task automatic test_fdb_insert_relocation();
  localparam vid_t VID = 1;
  localparam int unsigned LEARN_PORT = 2;
  localparam int unsigned STATIC_PORT = 6;
  localparam int unsigned FULL_PORT = 7;
  mac_t target;
  mac_t second;
  mac_t learned[FDB_WAYS];
  mac_t statics[FDB_WAYS];
  int unsigned slot_of[mac_t];
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  fdb_entry_t entry;

  start_dut();

  // keys whose candidate rows agree with the new key's in ways 0 to w
  target = unicast_mac(32'h5100);
  for (int way = 0; way < FDB_WAYS; way++) begin
    learned[way] = fdb_sharing_mac(target, VID, way + 1);
  end
  second = unicast_mac(32'h5200);
  for (int way = 0; way < FDB_WAYS; way++) begin
    statics[way] = fdb_sharing_mac(second, VID, way + 1);
  end

  // each learned address takes the lowest free way, which is the new key's slot there
  for (int way = 0; way < FDB_WAYS; way++) begin
    void'(send(LEARN_PORT + way, l2_frame('1, learned[way], 1'b0, '0, '0, 64, new_id())));
    wait_drain();
    fdb_expect_slot(learned[way], VID, 1'b0, port_mask_t'(1) << (LEARN_PORT + way), fdb_slot(
                    target, VID, way));
  end

  // the new key takes a candidate of its own, and every learned address stays
  entry = '0;
  entry.is_static = 1'b1;
  entry.ports = port_mask_t'(1) << STATIC_PORT;
  entry.vid = VID;
  entry.mac = target;
  table_expect(TBL_FDB, TOP_INSERT, 1'b0, 0, tbl_data_t'(entry), TST_OK, slot, response);
  fdb_expect_candidate(target, VID, 1'b1, port_mask_t'(1) << STATIC_PORT, slot_of);
  for (int way = 0; way < FDB_WAYS; way++) begin
    fdb_expect_candidate(learned[way], VID, 1'b0, port_mask_t'(1) << (LEARN_PORT + way), slot_of);
  end
  foreach (slot_of[mac]) $display("fdb %012x in slot %0d", mac, slot_of[mac]);
  if (slot_of.size() != FDB_WAYS + 1) begin
    tb_error($sformatf("%0d distinct slots hold the five keys", slot_of.size()));
  end

  // four static entries leave the second key no room, since static entries never move
  for (int way = 0; way < FDB_WAYS; way++) begin
    entry.ports = port_mask_t'(1) << FULL_PORT;
    entry.mac   = statics[way];
    table_expect(TBL_FDB, TOP_INSERT, 1'b0, 0, tbl_data_t'(entry), TST_OK, slot, response);
    fdb_expect_slot(statics[way], VID, 1'b1, port_mask_t'(1) << FULL_PORT, fdb_slot(second, VID, way
                    ));
  end
  model.learn_capacity = 2 * FDB_WAYS + 1;
  entry.mac = second;
  table_expect(TBL_FDB, TOP_INSERT, 1'b0, 0, tbl_data_t'(entry), TST_FULL, slot, response);
  for (int way = 0; way < FDB_WAYS; way++) begin
    fdb_expect_slot(statics[way], VID, 1'b1, port_mask_t'(1) << FULL_PORT, fdb_slot(second, VID, way
                    ));
    fdb_expect_slot(learned[way], VID, 1'b0, port_mask_t'(1) << (LEARN_PORT + way),
                    slot_of[learned[way]]);
  end
  fdb_expect_absent(second, VID);

  // after the commit each address is reached on its own port alone
  commit();
  for (int way = 0; way < FDB_WAYS; way++) begin
    int unsigned source;
    source = LEARN_PORT + (way + 1) % FDB_WAYS;
    void'(send(source, l2_frame(target, learned[(way+1)%FDB_WAYS], 1'b0, '0, '0, 72, new_id())));
    void'(send(
        source, l2_frame(learned[way], learned[(way+1)%FDB_WAYS], 1'b0, '0, '0, 80, new_id())
    ));
    void'(send(
        source, l2_frame(statics[way], learned[(way+1)%FDB_WAYS], 1'b0, '0, '0, 96, new_id())
    ));
  end
  drain_and_check();
endtask

function automatic logic [FDB_ROW_W-1:0] fdb_row(input int unsigned way, input fdb_bits_t key);
  logic [31:0] state;
  logic [FDB_ROW_W-1:0] row;
  state = FDB_SEEDS[way];
  row   = '0;
  for (int i = 0; i < FDB_KEY_BITS; i++) begin
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    if (key[i]) row ^= state[FDB_ROW_W-1:0];
  end
  return row;
endfunction

function automatic fdb_rows_t fdb_rows(input mac_t mac, input vid_t vid);
  fdb_rows_t rows;
  for (int way = 0; way < FDB_WAYS; way++) rows[way] = fdb_row(way, {vid, mac});
  return rows;
endfunction

function automatic int unsigned fdb_slot(input mac_t mac, input vid_t vid, input int unsigned way);
  return way * FDB_ROWS + int'(fdb_row(way, {vid, mac}));
endfunction

// A unicast address whose rows agree with the key's in the first `shared` ways and differ in
// the others. The hash is linear, so the differences that keep those rows form the null space
// of their hash columns over the address bits other than the group bit.
function automatic mac_t fdb_sharing_mac(input mac_t base, input vid_t vid,
                                         input int unsigned shared);
  localparam int unsigned GROUP_BIT = 40;
  localparam int unsigned EQ_W = FDB_WAYS * FDB_ROW_W;
  logic [EQ_W-1:0] basis[EQ_W];
  mac_t basis_diff[EQ_W];
  logic [EQ_W-1:0] mask;
  mac_t null_space[$];
  fdb_rows_t base_rows;
  fdb_rows_t rows;
  mac_t diff;
  mac_t candidate;
  bit good;

  for (int i = 0; i < EQ_W; i++) basis[i] = '0;
  mask = '0;
  for (int way = 0; way < int'(shared); way++) mask[way*FDB_ROW_W+:FDB_ROW_W] = '1;

  // elimination over the columns of single address bits
  for (int bit_index = 0; bit_index < $bits(mac_t); bit_index++) begin
    logic [EQ_W-1:0] column;
    bit placed;
    if (bit_index == GROUP_BIT) continue;
    placed = 1'b0;
    diff   = mac_t'(1) << bit_index;
    column = EQ_W'(fdb_rows(diff, '0)) & mask;
    for (int pivot = EQ_W - 1; pivot >= 0; pivot--) begin
      if (!column[pivot]) continue;
      if (basis[pivot] == '0) begin
        basis[pivot] = column;
        basis_diff[pivot] = diff;
        placed = 1'b1;
        break;
      end
      column ^= basis[pivot];
      diff ^= basis_diff[pivot];
    end
    if (!placed) null_space.push_back(diff);
  end

  base_rows = fdb_rows(base, vid);
  for (int attempt = 0; attempt < 1000; attempt++) begin
    diff = '0;
    foreach (null_space[i]) if ($urandom_range(1) != 0) diff ^= null_space[i];
    candidate = base ^ diff;
    rows = fdb_rows(candidate, vid);
    good = (diff != '0);
    for (int way = 0; way < FDB_WAYS; way++) begin
      if ((rows[way] == base_rows[way]) != (way < int'(shared))) good = 0;
    end
    if (good) return candidate;
  end
  tb_error($sformatf("no address shares %0d rows with %012x", shared, base));
  return base;
endfunction

task automatic fdb_expect_slot(input mac_t mac, input vid_t vid, input bit is_static,
                               input port_mask_t ports, input int unsigned expected_slot);
  tbl_status_e status;
  int unsigned slot;
  fdb_entry_t  entry;
  fdb_lookup(mac, vid, 1'b0, status, slot, entry);
  if (status != TST_OK || entry.is_static != is_static || entry.ports != ports ||
      slot != expected_slot) begin
    tb_error($sformatf(
             "fdb %012x: status %s, slot %0d, static %0d, ports %02x, expected slot %0d, static %0d, ports %02x",
             mac,
             status.name(),
             slot,
             entry.is_static,
             entry.ports,
             expected_slot,
             is_static,
             ports
             ));
  end
endtask

// found in one of its own candidate slots, which no other key of the test holds
task automatic fdb_expect_candidate(input mac_t mac, input vid_t vid, input bit is_static,
                                    input port_mask_t ports, ref int unsigned slot_of[mac_t]);
  tbl_status_e status;
  int unsigned slot;
  fdb_entry_t entry;
  bit own;
  fdb_lookup(mac, vid, 1'b0, status, slot, entry);
  own = 1'b0;
  for (int way = 0; way < FDB_WAYS; way++) if (slot == fdb_slot(mac, vid, way)) own = 1'b1;
  foreach (slot_of[other]) if (slot_of[other] == slot) own = 1'b0;
  if (status != TST_OK || entry.is_static != is_static || entry.ports != ports || !own) begin
    tb_error($sformatf(
             "fdb %012x: status %s, slot %0d (own free candidate %0d), static %0d, ports %02x",
             mac,
             status.name(),
             slot,
             own,
             entry.is_static,
             entry.ports
             ));
  end
  slot_of[mac] = slot;
endtask

task automatic fdb_expect_absent(input mac_t mac, input vid_t vid);
  tbl_status_e status;
  int unsigned slot;
  fdb_entry_t  entry;
  fdb_lookup(mac, vid, 1'b0, status, slot, entry);
  if (status != TST_NOT_FOUND) begin
    tb_error(
        $sformatf(
        "fdb %012x: status %s, ports %02x, expected TST_NOT_FOUND", mac, status.name(), entry.ports
        ));
  end
endtask
