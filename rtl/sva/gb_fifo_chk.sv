// FIFO checker
module gb_fifo_chk #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 4,
    parameter integer ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             push_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Data is checked only at the output
    input logic [WIDTH-1:0] push_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             pop_valid,
    input logic             pop_ready,
    input logic [WIDTH-1:0] pop_data,
    input logic [ ADDR_W:0] count
);

  localparam logic [ADDR_W:0] Full = DEPTH[ADDR_W:0];

  // Occupancy stays within the depth
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= Full);

  // Full and empty follow the count
  ready_when_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != Full));
  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != 0));

  // Count moves by the handshakes
  count_tracks_handshakes :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || count == $past(
      count
  ) + {{ADDR_W{1'b0}}, $past(
      push_valid && push_ready
  )} - {{ADDR_W{1'b0}}, $past(
      pop_valid && pop_ready
  )});

  // Head data holds while not popped
  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n && pop_valid && !pop_ready
  ) || pop_data == $past(
      pop_data
  ));

endmodule

bind gb_fifo gb_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_gb_fifo_chk (.*);
