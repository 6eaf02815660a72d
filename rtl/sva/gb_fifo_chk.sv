// FIFO checker
module gb_fifo_chk #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer ADDR_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push_valid,
    input logic              push_ready,
    input logic [WIDTH-1:0]  push_data,
    input logic              pop_valid,
    input logic              pop_ready,
    input logic [WIDTH-1:0]  pop_data,
    input logic [ADDR_W:0]   count
);

  // Occupancy stays within the depth
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  // Full and empty follow the count
  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != DEPTH));
  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != 0));

  // Count moves by the handshakes
  count_tracks_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ##1 count == $past(count) + ($past(push_valid && push_ready) ? 1 : 0)
                              - ($past(pop_valid && pop_ready) ? 1 : 0));

  // Head data holds while not popped
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_valid && !pop_ready |=> $stable(pop_data));

endmodule

bind gb_fifo gb_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_gb_fifo_chk (.*);
