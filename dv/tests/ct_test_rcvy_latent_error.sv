// latent error detection: quiet while both paths deliver, interrupt once one path falls silent
task automatic test_rcvy_latent_error();
  localparam stream_t STREAM = 44;
  localparam int unsigned OUT_PORT = 2;
  localparam int unsigned FRAME_BYTES = 80;
  localparam longint FRAME_GAP_NS = 2_500;
  localparam int unsigned HEALTHY_FRAMES = 60;
  localparam int unsigned BROKEN_FRAMES = 40;
  rcvy_entry_t params;
  logic [31:0] words[9];
  logic [APB_DW-1:0] status;
  int unsigned next_seq;

  start_dut();
  params = rcvy_params(8, 0);
  params.latent_en = 1'b1;
  params.latent_diff = 16'd3;
  params.latent_period = 16'd1;
  params.latent_reset_period = 16'd3;
  rcvy_stream(STREAM, TSN_LISTENER, port_mask_t'(1 << OUT_PORT), params);
  commit();
  u_apb.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_LATENT_ERROR));
  u_apb.write_ok(REG_IRQ_STATUS, IRQ_MASK);

  // both paths healthy for more than two ticks
  next_seq = 0;
  for (int i = 0; i < HEALTHY_FRAMES; i++) begin
    rcvy_in_order(STREAM, TSN_LISTENER, '{0, 1}, '{seq_t'(next_seq), seq_t'(next_seq)},
                  FRAME_BYTES, 0, FRAME_GAP_NS / 2);
    next_seq++;
    if (i % 12 == 11) begin
      u_apb.read_ok(REG_IRQ_STATUS, status);
      if (irq) tb_error("irq_o high while both paths deliver");
    end
  end

  // path B silent: the difference grows by one a frame, about 26 a tick
  for (int i = 0; i < BROKEN_FRAMES; i++) begin
    rcvy_in_order(STREAM, TSN_LISTENER, '{0}, '{seq_t'(next_seq)}, FRAME_BYTES, 0, FRAME_GAP_NS);
    next_seq++;
  end
  wait_cycles(int'(2 * RCVY_TICK_NS * 8 / 25));
  u_apb.read_ok(REG_IRQ_STATUS, status);
  if (!status[IRQ_LATENT_ERROR]) tb_error("no latent error with one path silent");
  if (!irq) tb_error("irq_o low with the latent error enabled and pending");

  // no frames: once the next latent error reset clears the difference, the error stays clear
  wait_cycles(int'(4 * RCVY_TICK_NS * 8 / 25));
  u_apb.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_LATENT_ERROR));
  wait_cycles(int'(2 * RCVY_TICK_NS * 8 / 25));
  u_apb.read_ok(REG_IRQ_STATUS, status);
  if (status[IRQ_LATENT_ERROR] || irq) tb_error("latent error raised again after both paths recovered");

  drain_and_check();
  rcvy_counts(STREAM, words);
  if (words[7] < 2) tb_error($sformatf("only %0d latent error resets in the run", words[7]));
endtask
