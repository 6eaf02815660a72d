// Command unit cover points
`include "gb_defs.vh"

module gb_cov_cmd (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        stat_req_valid,
    input logic                        stat_req_ready,
    input logic [        `GB_ST_W-1:0] rec_status,
    input logic [                 7:0] rec_opcode,
    input logic                        stat_done_valid,
    input logic                        stat_done_error,
    input logic                        desc_rsp_valid,
    input logic [                 1:0] desc_rsp_resp,
    input logic                        ring_full_wait,
    input logic [`GB_NUM_QUEUES*5-1:0] q_status,
    input logic [  `GB_NUM_QUEUES-1:0] queue_busy
);

  localparam integer Queues = `GB_NUM_QUEUES;

  logic [Queues*5-1:0] q_status_reg;
  logic                pause_busy;
  logic                drain_stop;
  logic                aborting;

  wire                 rec_fire = stat_req_valid && stat_req_ready;

  // Keep the previous queue states
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_status_reg <= '0;
    end else begin
      q_status_reg <= q_status;
    end
  end

  // Find queue transitions of interest
  always_comb begin
    pause_busy = 1'b0;
    drain_stop = 1'b0;
    aborting   = 1'b0;
    for (int q = 0; q < Queues; q++) begin
      if (q_status_reg[q*5+`GB_QST_RUNNING] && q_status[q*5+`GB_QST_PAUSED] && queue_busy[q]) begin
        pause_busy = 1'b1;
      end
      if (q_status_reg[q*5+`GB_QST_DRAINING] && q_status[q*5+`GB_QST_PAUSED] && !queue_busy[q]) begin
        drain_stop = 1'b1;
      end
      if (q_status[q*5+`GB_QST_ABORTING]) begin
        aborting = 1'b1;
      end
    end
  end

  // Status codes of written records
  c_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_OK));
  c_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_ABORTED));
  c_status_mem_error :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_MEM_ERROR));
  c_status_write_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_WRITE_ERROR));
  c_status_bad_opcode :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_BAD_OPCODE));
  c_status_bad_slot :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_BAD_SLOT));
  c_status_bad_keyset :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_BAD_KEYSET));
  c_status_bad_level :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_BAD_LEVEL));
  c_status_bad_rots :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_BAD_ROTS));
  c_status_unsupported :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_UNSUPPORTED));
  c_status_too_large :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_TOO_LARGE));
  c_status_desc_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_DESC_ERROR));
  c_status_param_crc :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_PARAM_CRC));
  c_status_param_illegal :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_PARAM_ILLEGAL));
  c_status_param_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_PARAM_READ));
  c_status_bad_partition :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_status == `GB_ST_BAD_PARTITION));
  c_status_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_status == `GB_ST_OVERLAP));

  // Opcodes of written records
  c_opcode_ks :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_opcode == `GB_OP_KS));
  c_opcode_rot :
  cover property (@(posedge clk) disable iff (!rst_n) rec_fire && (rec_opcode == `GB_OP_ROT));
  c_opcode_param_load :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_opcode == `GB_OP_PARAM_LOAD));
  c_opcode_other :
  cover property (@(posedge clk) disable iff (!rst_n)
    rec_fire && (rec_opcode != `GB_OP_KS) && (rec_opcode != `GB_OP_ROT) &&
    (rec_opcode != `GB_OP_PARAM_LOAD) && (rec_status != `GB_ST_DESC_ERROR));

  // Descriptor fetch and record write errors
  c_desc_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_rsp_valid && (desc_rsp_resp == `GB_RESP_SLVERR));
  c_desc_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
    desc_rsp_valid && (desc_rsp_resp == `GB_RESP_DECERR));
  c_record_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) stat_done_valid && stat_done_error);

  // Full status ring
  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full_wait);
  c_ring_full_abort :
  cover property (@(posedge clk) disable iff (!rst_n) ring_full_wait && aborting);

  // Pause and drain
  c_pause_busy :
  cover property (@(posedge clk) disable iff (!rst_n) pause_busy);
  c_drain_stop :
  cover property (@(posedge clk) disable iff (!rst_n) drain_stop);

endmodule

bind gb_cmd gb_cov_cmd u_gb_cov_cmd (
    .clk            (clk),
    .rst_n          (rst_n),
    .stat_req_valid (stat_req_valid),
    .stat_req_ready (stat_req_ready),
    .rec_status     (stat_req_data[`GB_REC_STATUS]),
    .rec_opcode     (stat_req_data[`GB_REC_OPCODE]),
    .stat_done_valid(stat_done_valid),
    .stat_done_error(stat_done_resp[1]),
    .desc_rsp_valid (desc_rsp_valid),
    .desc_rsp_resp  (desc_rsp_resp),
    .ring_full_wait (ring_full_wait),
    .q_status       (q_status),
    .queue_busy     (queue_busy)
);
