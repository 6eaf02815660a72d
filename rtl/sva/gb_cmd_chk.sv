// Command unit checker
`include "gb_defs.vh"

module gb_cmd_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         irq,
    input logic [                  3:0] irq_status_reg,
    input logic [                  3:0] irq_enable_reg,
    input logic                         desc_req_valid,
    input logic                         desc_req_ready,
    input logic [                 63:0] desc_req_addr,
    input logic                         desc_rsp_valid,
    input logic                         fetch_active_reg,
    input logic                         stat_req_valid,
    input logic                         stat_req_ready,
    input logic [                 63:0] stat_req_addr,
    input logic [       `GB_DESC_W-1:0] stat_req_data,
    input logic [                 31:0] s_prod,
    input logic [                 31:0] s_cons,
    input logic [                  4:0] s_size,
    input logic                         job_valid,
    input logic                         job_fence,
    input logic [                  1:0] job_queue,
    input logic                         ctx_free,
    input logic [   `GB_NUM_QUEUES-1:0] queue_busy,
    input logic                         load_valid,
    input logic                         load_ready,
    input logic [                  1:0] load_queue,
    input logic                         load_done_valid,
    input logic [                  1:0] load_done_queue,
    input logic                         abort_valid,
    input logic [                  1:0] abort_queue,
    input logic [   `GB_NUM_QUEUES-1:0] launch_fire,
    input logic [`GB_NUM_QUEUES*32-1:0] q_cons,
    input logic [ `GB_NUM_QUEUES*5-1:0] q_status,
    input logic [     `GB_NUM_QUEUES:0] rec_req,
    input logic                         rec_found,
    input logic                         rec_ready,
    input logic [                  2:0] rec_pick,
    input logic [   `GB_NUM_QUEUES-1:0] fetch_error_taken,
    input logic [   `GB_NUM_QUEUES-1:0] error_pending,
    input logic [   `GB_NUM_QUEUES-1:0] own_error,
    input logic                         stage_unsent,
    input logic [                  1:0] stage_queue,
    input logic [                  7:0] stage_status
);

  import gb_chk_pkg::*;

  localparam integer Queues = `GB_NUM_QUEUES;

  logic [Queues*32-1:0] next_index_reg;
  logic [Queues*32-1:0] past_cons_reg;
  logic                 past_rst_n_reg;

  wire  [          1:0] rec_queue = stat_req_data[`GB_REC_QUEUE];
  wire  [         31:0] rec_index = stat_req_data[`GB_REC_DESC_INDEX];
  wire  [          7:0] rec_status = stat_req_data[`GB_REC_STATUS];
  wire                  rec_fire = stat_req_valid && stat_req_ready;

  // Follow the next record index of every queue
  always_ff @(posedge clk) begin
    past_rst_n_reg <= rst_n;
    past_cons_reg  <= q_cons;
    if (!rst_n) begin
      next_index_reg <= '0;
    end else if (rec_fire && (rec_status != `GB_ST_DESC_ERROR)) begin
      next_index_reg[32*rec_queue+:32] <= rec_index + 1'b1;
    end
  end

  // Follow each queue's load from its launch to its record
  logic [Queues-1:0] load_open_reg;
  logic [Queues-1:0] load_done_reg;
  logic [Queues-1:0] aborting_reg;
  wire               rec_load = rec_fire && (stat_req_data[`GB_REC_OPCODE] == `GB_OP_PARAM_LOAD)
      && (rec_status != `GB_ST_DESC_ERROR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_open_reg <= '0;
      load_done_reg <= '0;
      aborting_reg  <= '0;
    end else begin
      for (int q = 0; q < Queues; q++) aborting_reg[q] <= q_status[5*q+3];
      if (load_valid && load_ready) load_open_reg[load_queue] <= 1'b1;
      if (load_done_valid) load_done_reg[load_done_queue] <= 1'b1;
      if (rec_load) begin
        load_open_reg[rec_queue] <= 1'b0;
        load_done_reg[rec_queue] <= 1'b0;
      end
    end
  end

  // Write a load's record only after its done, and end an abort only after that record
  a_load_record_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_load || load_done_reg[rec_queue]);

  a_load_done_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !load_done_valid || (load_open_reg[load_done_queue] && !load_done_reg[load_done_queue]));

  // Launch nothing more from a queue until its load's record is written
  for (genvar gq = 0; gq < Queues; gq++) begin : g_load_blocks
    a_load_blocks_launch :
    assert property (@(posedge clk) disable iff (!rst_n) !launch_fire[gq] || !load_open_reg[gq]);
  end

  for (genvar gq = 0; gq < Queues; gq++) begin : g_abort
    a_abort_waits_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(aborting_reg[gq] && !q_status[5*gq+3]) || !load_open_reg[gq]);
  end

  // Tell the parameter unit of an abort only on entry to ABORTING
  a_abort_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !abort_valid || (q_status[5*abort_queue+3] && !aborting_reg[abort_queue]));

  // Write the records of a queue in descriptor order
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_fire || (rec_index == next_index_reg[32*rec_queue+:32]));

  // Never record a descriptor that has not left the ring
  a_record_consumed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_fire || (rec_status == `GB_ST_DESC_ERROR)
      || ((q_cons[32*rec_queue+:32] - rec_index - 1'b1) < 32'h8000_0000));

  // Never overfill the status ring, unless S_CONS was written ahead of S_PROD
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stat_req_valid || ({1'b0, s_prod - s_cons} < (33'd1 << s_size))
      || (s_prod - s_cons >= 32'h8000_0000));

  // Hold client requests until taken
  a_desc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, desc_req_valid, desc_req_ready, desc_req_addr
  ));

  a_stat_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_held(
      rst_n, stat_req_valid, stat_req_ready, {stat_req_addr, stat_req_data}
  ));

  a_desc_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !desc_rsp_valid || fetch_active_reg);

  // Offer work only when the sequencer and the queue allow it
  a_job_ctx_free :
  assert property (@(posedge clk) disable iff (!rst_n) !job_valid || ctx_free);

  a_job_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(job_valid && job_fence) || !queue_busy[job_queue]);

  a_load_queue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !load_valid || !queue_busy[load_queue]);

  // Move the consumer index only at a launch, by one
  for (genvar gq = 0; gq < Queues; gq++) begin : g_cons
    a_cons_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !past_rst_n_reg || (q_cons[32*gq+:32] == past_cons_reg[32*gq+:32] + {31'd0, $past(
        launch_fire[gq]
    )}));
  end

  // Serve some record source whenever one is waiting
  a_rec_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) !(|rec_req) || rec_found);

  // Serve each waiting source before any other source twice
  localparam integer Sources = Queues + 1;
  logic [2:0] rec_waits_reg                      [Sources];
  wire        rec_grant = rec_ready && rec_found;

  for (genvar gs = 0; gs < Sources; gs++) begin : g_rec_fair
    always_ff @(posedge clk) begin
      if (!rst_n || !rec_req[gs] || (rec_grant && (rec_pick == gs))) begin
        rec_waits_reg[gs] <= '0;
      end else if (rec_grant) begin
        rec_waits_reg[gs] <= rec_waits_reg[gs] + 1'b1;
      end
    end

    a_rec_fair :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rec_waits_reg[gs]) < Sources);
  end

  // Count fetch errors that still owe their DESC_ERROR record
  logic [1:0] error_owed_reg                                                 [Queues];
  wire        rec_desc_error = rec_fire && (rec_status == `GB_ST_DESC_ERROR);

  for (genvar gq = 0; gq < Queues; gq++) begin : g_desc_error
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        error_owed_reg[gq] <= '0;
      end else begin
        error_owed_reg[gq] <= error_owed_reg[gq] + {1'b0, fetch_error_taken[gq]}
            - {1'b0, rec_desc_error && (rec_queue == gq)};
      end
    end

    // Write a DESC_ERROR record only for a fetch error, once
    a_desc_error_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(rec_desc_error && (rec_queue == gq)) || (error_owed_reg[gq] != 2'd0));

    // Hold every owed record in exactly one place until it is written
    a_desc_error_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        error_owed_reg[gq] == {1'b0, error_pending[gq]} + {1'b0, own_error[gq]}
        + {1'b0, stage_unsent && (stage_queue == gq) && (stage_status == `GB_ST_DESC_ERROR)});
  end

  // Drive the interrupt from the enabled causes
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg));

endmodule

bind gb_cmd gb_axil_chk #(
    .ADDR_W(`GB_LITE_ADDR_W),
    .DATA_W(`GB_LITE_DATA_W)
) u_gb_axil_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr(s_axil_awaddr),
    .awprot(s_axil_awprot),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .wdata(s_axil_wdata),
    .wstrb(s_axil_wstrb),
    .bvalid(s_axil_bvalid),
    .bready(s_axil_bready),
    .bresp(s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr(s_axil_araddr),
    .arprot(s_axil_arprot),
    .rvalid(s_axil_rvalid),
    .rready(s_axil_rready),
    .rdata(s_axil_rdata),
    .rresp(s_axil_rresp)
);

bind gb_cmd gb_cmd_chk u_gb_cmd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .irq(irq),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .desc_req_valid(desc_req_valid),
    .desc_req_ready(desc_req_ready),
    .desc_req_addr(desc_req_addr),
    .desc_rsp_valid(desc_rsp_valid),
    .fetch_active_reg(fetch_active_reg),
    .stat_req_valid(stat_req_valid),
    .stat_req_ready(stat_req_ready),
    .stat_req_addr(stat_req_addr),
    .stat_req_data(stat_req_data),
    .s_prod(s_prod),
    .s_cons(s_cons),
    .s_size(s_size),
    .job_valid(job_valid),
    .job_fence(job_desc[`GB_DESC_FENCE]),
    .job_queue(job_queue),
    .ctx_free(ctx_free),
    .queue_busy(queue_busy),
    .load_valid(load_valid),
    .load_ready(load_ready),
    .load_queue(load_queue),
    .load_done_valid(load_done_valid),
    .load_done_queue(load_done_queue),
    .abort_valid(abort_valid),
    .abort_queue(abort_queue),
    .launch_fire(launch_fire),
    .q_cons(q_cons),
    .q_status(q_status),
    .rec_req(rec_req),
    .rec_found(rec_found),
    .rec_ready(rec_ready),
    .rec_pick(rec_pick),
    .fetch_error_taken({
      g_queue[3].u_queue.fetch_failed && !g_queue[3].u_queue.cmd_abort,
      g_queue[2].u_queue.fetch_failed && !g_queue[2].u_queue.cmd_abort,
      g_queue[1].u_queue.fetch_failed && !g_queue[1].u_queue.cmd_abort,
      g_queue[0].u_queue.fetch_failed && !g_queue[0].u_queue.cmd_abort
    }),
    .error_pending({
      g_queue[3].u_queue.err_pend_reg,
      g_queue[2].u_queue.err_pend_reg,
      g_queue[1].u_queue.err_pend_reg,
      g_queue[0].u_queue.err_pend_reg
    }),
    .own_error({
      g_queue[3].u_queue.own_valid && (g_queue[3].u_queue.own_reg[`GB_REC_STATUS] == `GB_ST_DESC_ERROR),
      g_queue[2].u_queue.own_valid && (g_queue[2].u_queue.own_reg[`GB_REC_STATUS] == `GB_ST_DESC_ERROR),
      g_queue[1].u_queue.own_valid && (g_queue[1].u_queue.own_reg[`GB_REC_STATUS] == `GB_ST_DESC_ERROR),
      g_queue[0].u_queue.own_valid && (g_queue[0].u_queue.own_reg[`GB_REC_STATUS] == `GB_ST_DESC_ERROR)
    }),
    .stage_unsent(u_stat.hold_reg && !u_stat.sent_reg),
    .stage_queue(u_stat.queue_reg),
    .stage_status(u_stat.data_reg[`GB_REC_STATUS])
);
