// Key expansion testbench top
`include "gb_defs.vh"

module tb_kexp (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  cmd_valid,
    output logic                  cmd_ready,
    input  logic [ `GB_KXC_W-1:0] cmd_data,
    output logic                  done_valid,
    output logic [ `GB_TAG_W-1:0] done_tag,
    output logic                  spad_wr_req_valid,
    input  logic                  spad_wr_req_ready,
    output logic [`GB_SLOT_W-1:0] spad_wr_req_slot,
    output logic [`GB_LINE_W-1:0] spad_wr_req_wdata,
    output logic [           4:0] rounds,
    output logic [           4:0] stalls
);

  localparam integer Lanes = 24;

  logic [Lanes-1:0] lane_step;
  logic [Lanes-1:0] lane_stall;

  gb_kexp u_kexp (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd_data         (cmd_data),
      .done_valid       (done_valid),
      .done_tag         (done_tag),
      .spad_wr_req_valid(spad_wr_req_valid),
      .spad_wr_req_ready(spad_wr_req_ready),
      .spad_wr_req_slot (spad_wr_req_slot),
      .spad_wr_req_wdata(spad_wr_req_wdata)
  );

  // Count Keccak rounds and blocks waiting for the sampler
  for (genvar l = 0; l < Lanes; l++) begin : g_probe
    assign lane_step[l] = u_kexp.g_lane[l].u_lane.u_perm.load
        || (u_kexp.g_lane[l].u_lane.u_perm.step && !u_kexp.g_lane[l].u_lane.u_perm.halt);
    assign lane_stall[l] = u_kexp.g_lane[l].u_lane.u_perm.block_valid
        && !u_kexp.g_lane[l].u_lane.u_perm.block_take && !u_kexp.g_lane[l].u_lane.u_perm.halt;
  end

  always_comb begin
    rounds = '0;
    stalls = '0;
    for (int l = 0; l < Lanes; l++) begin
      rounds = rounds + 5'(lane_step[l]);
      stalls = stalls + 5'(lane_stall[l]);
    end
  end

endmodule
