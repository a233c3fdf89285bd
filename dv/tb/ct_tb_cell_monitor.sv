module ct_tb_cell_monitor
  import ct_pkg::*;
  import ct_tb_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic      [NUM_PORTS-1:0] alloc_valid_i,
    input cell_t     [NUM_PORTS-1:0] alloc_cell_i,
    input logic      [NUM_PORTS-1:0] alloc_pop_i,
    input logic      [NUM_PORTS-1:0] cell_wr_valid_i,
    input cell_wr_t  [NUM_PORTS-1:0] cell_wr_i,
    input logic      [NUM_PORTS-1:0] cell_wr_ready_i,
    input logic      [NUM_PORTS-1:0] rx_free_valid_i,
    input free_req_t [NUM_PORTS-1:0] rx_free_i,
    input logic      [NUM_PORTS-1:0] rx_free_ready_i,
    input logic                      q_free_valid_i,
    input free_req_t                 q_free_i,
    input logic                      q_free_ready_i
);

  typedef enum int unsigned {
    CELL_FREE,
    CELL_ALLOCATED,
    CELL_WRITTEN
  } cell_state_e;

  cell_state_e state[NUM_CELLS];
  cell_t link[NUM_CELLS];
  longint unsigned writes;
  longint unsigned frees;
  longint unsigned freed_cells;

  function automatic void clear();
    for (int i = 0; i < NUM_CELLS; i++) begin
      state[i] = CELL_FREE;
      link[i]  = '0;
    end
  endfunction

  initial clear();

  // port is -1 for the queue manager
  function automatic string free_source(int port);
    return (port < 0) ? "queue manager" : $sformatf("ingress port %0d", port);
  endfunction

  function automatic void free_chain(int port, free_req_t request);
    cell_t current;
    current = request.head;
    for (int i = 0; i < int'(request.cells); i++) begin
      case (state[current])
        CELL_FREE:
        tb_error($sformatf("cells: %s frees cell %0d twice", free_source(port), current));
        CELL_ALLOCATED:
        tb_error($sformatf(
                 "cells: %s frees cell %0d that was never written", free_source(port), current));
        default: ;
      endcase
      state[current] = CELL_FREE;
      freed_cells++;
      if (i + 1 == int'(request.cells)) begin
        if (current != request.tail) begin
          tb_error($sformatf(
                   "cells: %s chain from %0d ends at %0d, tail is %0d",
                   free_source(
                       port
                   ),
                   request.head,
                   current,
                   request.tail
                   ));
        end
      end else begin
        current = link[current];
      end
    end
    frees++;
  endfunction

  // a count of cells still held by frames, used once traffic has drained
  function automatic int unsigned live_cells();
    int unsigned count;
    count = 0;
    for (int i = 0; i < NUM_CELLS; i++) if (state[i] == CELL_WRITTEN) count++;
    return count;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (alloc_valid_i[port] && alloc_pop_i[port]) begin
          if (state[alloc_cell_i[port]] == CELL_WRITTEN) begin
            tb_error($sformatf(
                     "cells: cell %0d handed to port %0d while in use", alloc_cell_i[port], port));
          end
          state[alloc_cell_i[port]] = CELL_ALLOCATED;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (cell_wr_valid_i[port] && cell_wr_ready_i[port]) begin
          if (state[cell_wr_i[port].addr] == CELL_WRITTEN) begin
            tb_error($sformatf(
                     "cells: port %0d overwrites live cell %0d", port, cell_wr_i[port].addr));
          end
          state[cell_wr_i[port].addr] = CELL_WRITTEN;
          link[cell_wr_i[port].addr]  = cell_wr_i[port].next;
          writes++;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rx_free_valid_i[port] && rx_free_ready_i[port]) begin
          free_chain(port, rx_free_i[port]);
        end
      end
      if (q_free_valid_i && q_free_ready_i) free_chain(-1, q_free_i);
    end
  end

endmodule
