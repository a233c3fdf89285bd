// One broadcast frame from a 10G port, and a reset k cycles after its last beat, for every k
// from 0 to past the last-byte-in to first-byte-out bound. The frame is then somewhere between
// its last beat and its copies on egress, in one of the cycles for each of its stages. After
// each reset nothing that entered before it may leave, and counters and cells are at their
// reset state once the flush fragments have gone through.
task automatic test_reset_decision_sweep();
  localparam int unsigned SOURCE = 0;
  localparam int unsigned LAST_OFFSET = 48;
  localparam mac_t HOST = 48'h02_00_00_00_5e_00;

  start_dut();
  for (int unsigned offset = 0; offset <= LAST_OFFSET; offset++) begin
    void'(send(SOURCE, l2_frame('1, HOST, 1'b0, '0, '0, 64, new_id())));
    wait_sent();
    wait_cycles(offset);
    reset_dut();
    wait_ready();
    flush_ports();
    wait_drain();
    model_check_outputs();
    check_counters();
    check_cells();
    if (error_count != 0) begin
      $display("reset %0d cycles after the last beat failed", offset);
      break;
    end
  end
  drain_and_check();
endtask
