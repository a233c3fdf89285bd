// 1,024 random stream keys of every method, IPv6 included, must all insert and be found
task automatic test_dr4_sid_capacity();
  localparam int unsigned KEYS = NUM_STREAMS;
  sid_key_t keys[KEYS];
  int unsigned failures;
  int unsigned stash_slots;
  tbl_status_e status;
  logic [TBL_INDEX_W-1:0] slot;
  tbl_data_t response;
  sid_entry_t entry;

  start_dut();
  for (int i = 0; i < KEYS; i++) keys[i] = random_sid_key(i);

  failures = 0;
  stash_slots = 0;
  for (int i = 0; i < KEYS; i++) begin
    sid_insert(keys[i], stream_t'(i), status, slot);
    if (status != TST_OK) begin
      failures++;
      tb_error($sformatf("sid insert %0d of %0d: %s", i, KEYS, status.name()));
    end else if (32'(slot) >= SID_ENTRIES) begin
      stash_slots++;
    end
  end
  $display("sid capacity: %0d of %0d keys inserted, %0d in the stash", KEYS - failures, KEYS,
           stash_slots);

  // every key is found in the admin view with its own handle
  for (int i = 0; i < KEYS; i++) begin
    u_apb.table_op(TBL_SID, TOP_LOOKUP, 1'b0, '0, tbl_data_t'(keys[i]), status, slot, response);
    entry = sid_entry_t'(response[$bits(sid_entry_t)-1:0]);
    if (status != TST_OK || entry.stream != stream_t'(i) || entry.key != keys[i] ||
        !response[TBL_VALID_BIT]) begin
      tb_error($sformatf("sid lookup %0d: status %s stream %0d", i, status.name(), entry.stream));
    end
  end

  // and in the operational view after a commit, where frames use them
  commit();
  for (int i = 0; i < KEYS; i += 97) begin
    u_apb.table_op(TBL_SID, TOP_LOOKUP, 1'b1, '0, tbl_data_t'(keys[i]), status, slot, response);
    entry = sid_entry_t'(response[$bits(sid_entry_t)-1:0]);
    if (status != TST_OK || entry.stream != stream_t'(i)) begin
      tb_error($sformatf("sid operational lookup %0d: status %s", i, status.name()));
    end
  end
  drain_and_check();
endtask

function automatic sid_key_t random_sid_key(int unsigned index);
  sid_key_t key;
  key = '0;
  key.mac = {8'h02, 8'($urandom), 16'(index), 16'($urandom)};
  key.vid = vid_t'($urandom_range(4094, 1));
  case (index % 4)
    0: key.method = SID_METHOD_DEST;
    1: key.method = SID_METHOD_SOURCE;
    default: begin
      key.method = SID_METHOD_IP;
      key.ipv6   = (index % 4 == 3);
      if (key.ipv6) begin
        key.src_ip = {$urandom, $urandom, $urandom, 32'(index)};
        key.dst_ip = {32'hfd00_0000, $urandom, $urandom, $urandom};
      end else begin
        key.src_ip[31:0] = {8'd10, 24'(index)};
        key.dst_ip[31:0] = $urandom;
      end
      key.dscp = 6'($urandom);
      key.protocol = ($urandom_range(1) == 0) ? 8'd17 : 8'd6;
      key.src_port = 16'($urandom);
      key.dst_port = 16'($urandom);
    end
  endcase
  return key;
endfunction
