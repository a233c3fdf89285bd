// frames of the release unit waiting for their free, counted in ready cycles from the last copy
module ct_qm_release_bound
  import ct_pkg::*;
#(
    parameter int unsigned REF_W = $clog2(NUM_PORTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  [NUM_CTX-1:0] done_valid_i,
    input done_t [NUM_CTX-1:0] done_i,
    input logic  [NUM_CTX-1:0] done_ready_o,

    input logic  discard_valid_i,
    input done_t discard_i,
    input logic  discard_ready_o,

    input logic              count_wr_i,
    input cell_t             count_head_i,
    input logic  [REF_W-1:0] count_i,

    input logic      drop_i,
    input free_req_t drop_req_i,

    input logic      free_valid_o,
    input free_req_t free_o,
    input logic      free_ready_i
);

  localparam int unsigned FREE_BOUND = 19;

  typedef struct {
    cell_t       head;
    int unsigned waited;
  } waiting_t;

  int unsigned copies[cell_t];
  waiting_t waiting[$];
  int unsigned longest_q;

  function automatic void copy_done(input cell_t head);
    if (copies.exists(head) && (copies[head] != 0)) begin
      copies[head]--;
      if (copies[head] == 0) begin
        waiting.push_back('{head: head, waited: 0});
        copies.delete(head);
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copies.delete();
      waiting.delete();
      longest_q <= 0;
    end else begin
      int unsigned longest;

      // free taken, then one more ready cycle for the rest
      if (free_valid_o && free_ready_i) begin
        for (int index = 0; index < waiting.size(); index++) begin
          if (waiting[index].head == free_o.head) begin
            waiting.delete(index);
            break;
          end
        end
      end
      longest = 0;
      foreach (waiting[index]) begin
        waiting[index].waited += int'(free_ready_i);
        if (waiting[index].waited > longest) begin
          longest = waiting[index].waited;
        end
      end

      // last copies and drops start their wait
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (done_valid_i[ctx] && done_ready_o[ctx]) begin
          copy_done(done_i[ctx].head);
        end
      end
      if (discard_valid_i && discard_ready_o) begin
        copy_done(discard_i.head);
      end
      if (drop_i) begin
        waiting.push_back('{head: drop_req_i.head, waited: 0});
      end
      if (count_wr_i) begin
        copies[count_head_i] = int'(count_i);
      end

      longest_q <= longest;
    end
  end

  a_free_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) longest_q < FREE_BOUND)
  else $error("%m: a frame waited %0d ready cycles for its free", longest_q);

endmodule

bind ct_qm_release ct_qm_release_bound u_free_bound (.*);
