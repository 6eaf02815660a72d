// Command unit proof harness
`include "gb_defs.vh"

module gb_cmd_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rready,
    input logic        desc_req_ready,
    input logic        desc_rsp_valid,
    input logic [ 7:0] desc_opcode,
    input logic        desc_fence,
    input logic [ 1:0] desc_rsp_resp,
    input logic        stat_req_ready,
    input logic        stat_done_valid,
    input logic [ 1:0] stat_done_resp,
    input logic        job_ready,
    input logic        ctx_allow,
    input logic        cpl_valid,
    input logic [ 1:0] cpl_queue,
    input logic [ 7:0] cpl_status,
    input logic        load_ready,
    input logic        load_done_valid,
    input logic [ 1:0] load_done_queue,
    input logic [ 7:0] load_done_status
);

  localparam integer Queues = `GB_NUM_QUEUES;
  localparam integer Contexts = 2;

  // Sequencer model: jobs in flight per queue, oldest first
  logic [       1:0] seq_count_reg[0:Queues-1];
  logic [      31:0] seq_head_reg [0:Queues-1];
  logic [      31:0] seq_next_reg [0:Queues-1];
  logic [       3:0] seq_total;
  logic              ctx_free;
  logic [Queues-1:0] queue_busy;

  always_comb begin
    seq_total = '0;
    for (int q = 0; q < Queues; q++) begin
      seq_total = seq_total + {2'b0, seq_count_reg[q]};
      queue_busy[q] = (seq_count_reg[q] != 2'd0);
    end
    ctx_free = ctx_allow && (seq_total < Contexts);
  end

  logic [`GB_DESC_W-1:0] desc_rsp_data;
  logic [`GB_DESC_W-1:0] cpl_record;
  always_comb begin
    desc_rsp_data = '0;
    desc_rsp_data[`GB_DESC_OPCODE] = desc_opcode;
    desc_rsp_data[`GB_DESC_FENCE] = desc_fence;
    cpl_record = '0;
    cpl_record[`GB_REC_STATUS] = cpl_status;
    cpl_record[`GB_REC_QUEUE] = cpl_queue;
    cpl_record[`GB_REC_DESC_INDEX] = seq_head_reg[cpl_queue];
  end

  logic                  s_axil_awready;
  logic                  s_axil_wready;
  logic                  s_axil_bvalid;
  logic [           1:0] s_axil_bresp;
  logic                  s_axil_arready;
  logic                  s_axil_rvalid;
  logic [          31:0] s_axil_rdata;
  logic [           1:0] s_axil_rresp;
  logic                  irq;
  logic                  desc_req_valid;
  logic [          63:0] desc_req_addr;
  logic                  stat_req_valid;
  logic [          63:0] stat_req_addr;
  logic [`GB_DESC_W-1:0] stat_req_data;
  logic                  job_valid;
  logic [`GB_DESC_W-1:0] job_desc;
  logic [           1:0] job_queue;
  logic [          31:0] job_index;
  logic                  cpl_ready;
  logic                  abort_valid;
  logic [           1:0] abort_queue;
  logic                  load_valid;
  logic [           1:0] load_queue;
  logic [           2:0] load_slot;
  logic [          63:0] load_addr;
  logic [          63:0] cycle;

  gb_cmd dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(3'd0),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(3'd0),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .desc_req_valid(desc_req_valid),
      .desc_req_ready(desc_req_ready),
      .desc_req_addr(desc_req_addr),
      .desc_rsp_valid(desc_rsp_valid),
      .desc_rsp_data(desc_rsp_data),
      .desc_rsp_resp(desc_rsp_resp),
      .stat_req_valid(stat_req_valid),
      .stat_req_ready(stat_req_ready),
      .stat_req_addr(stat_req_addr),
      .stat_req_data(stat_req_data),
      .stat_done_valid(stat_done_valid),
      .stat_done_resp(stat_done_resp),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_queue(job_queue),
      .job_index(job_index),
      .ctx_free(ctx_free),
      .queue_busy(queue_busy),
      .cpl_valid(cpl_valid),
      .cpl_ready(cpl_ready),
      .cpl_queue(cpl_queue),
      .cpl_irq(1'b0),
      .cpl_record(cpl_record),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_queue(load_queue),
      .load_slot(load_slot),
      .load_addr(load_addr),
      .load_done_valid(load_done_valid),
      .load_done_queue(load_done_queue),
      .load_done_status(load_done_status),
      .load_done_detail(32'd0),
      .load_done_slot(3'd0),
      .load_done_gen(32'd0),
      .slot_state('0),
      .ntt_busy(1'b0),
      .dp_idle(1'b0),
      .cycle(cycle)
  );

  // Start in reset
  logic init_reg = 1'b1;
  logic past_rst_n_reg = 1'b0;
  always_ff @(posedge clk) begin
    init_reg <= 1'b0;
    past_rst_n_reg <= rst_n;
  end
  always_comb if (init_reg) assume (!rst_n);

  // Client responses only for requests outstanding
  logic desc_open_reg;
  logic stat_open_reg;
  logic [Queues-1:0] load_open_reg;
  logic cpl_hold_reg;
  logic [1:0] cpl_hold_queue_reg;
  logic [7:0] cpl_hold_status_reg;

  always_comb begin
    if (desc_rsp_valid) assume (desc_open_reg);
    if (stat_done_valid) assume (stat_open_reg);
    if (load_done_valid) assume (load_open_reg[load_done_queue]);
    if (job_ready) assume (ctx_free);
    if (cpl_valid) assume (seq_count_reg[cpl_queue] != 2'd0);
    if (cpl_valid) assume (cpl_status != `GB_ST_DESC_ERROR);
    if (load_done_valid) assume (load_done_status != `GB_ST_DESC_ERROR);
    if (cpl_hold_reg)
      assume (cpl_valid && (cpl_queue == cpl_hold_queue_reg)
                              && (cpl_status == cpl_hold_status_reg));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_open_reg <= 1'b0;
      stat_open_reg <= 1'b0;
      load_open_reg <= '0;
      cpl_hold_reg <= 1'b0;
      cpl_hold_queue_reg <= 2'd0;
      cpl_hold_status_reg <= 8'd0;
      for (int q = 0; q < Queues; q++) begin
        seq_count_reg[q] <= 2'd0;
        seq_head_reg[q]  <= 32'd0;
        seq_next_reg[q]  <= 32'd0;
      end
    end else begin
      if (desc_rsp_valid) desc_open_reg <= 1'b0;
      if (desc_req_valid && desc_req_ready) desc_open_reg <= 1'b1;
      if (stat_done_valid) stat_open_reg <= 1'b0;
      if (stat_req_valid && stat_req_ready) stat_open_reg <= 1'b1;
      if (load_done_valid) load_open_reg[load_done_queue] <= 1'b0;
      if (load_valid && load_ready) load_open_reg[load_queue] <= 1'b1;
      cpl_hold_reg <= cpl_valid && !cpl_ready;
      cpl_hold_queue_reg <= cpl_queue;
      cpl_hold_status_reg <= cpl_status;

      for (int q = 0; q < Queues; q++) begin
        if (job_valid && job_ready && (job_queue == q) && cpl_valid && cpl_ready && (cpl_queue == q)) begin
          seq_head_reg[q] <= (seq_count_reg[q] == 2'd1) ? job_index : seq_next_reg[q];
          seq_next_reg[q] <= job_index;
        end else if (job_valid && job_ready && (job_queue == q)) begin
          seq_count_reg[q] <= seq_count_reg[q] + 1'b1;
          if (seq_count_reg[q] == 2'd0) seq_head_reg[q] <= job_index;
          else seq_next_reg[q] <= job_index;
        end else if (cpl_valid && cpl_ready && (cpl_queue == q)) begin
          seq_count_reg[q] <= seq_count_reg[q] - 1'b1;
          seq_head_reg[q]  <= seq_next_reg[q];
        end
      end
    end
  end

  // Count descriptors that left the ring and still owe their record
  logic [2:0] owed_reg[0:Queues-1];
  logic [31:0] next_index_reg[0:Queues-1];
  logic [1:0] rec_queue;
  logic [7:0] rec_status;
  logic [31:0] rec_index;
  logic rec_fire;
  assign rec_queue  = stat_req_data[`GB_REC_QUEUE];
  assign rec_status = stat_req_data[`GB_REC_STATUS];
  assign rec_index  = stat_req_data[`GB_REC_DESC_INDEX];
  assign rec_fire   = stat_req_valid && stat_req_ready;

  logic [3:0] launch_fire;
  assign launch_fire = dut.launch_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) begin
        owed_reg[q] <= 3'd0;
        next_index_reg[q] <= 32'd0;
      end
    end else begin
      for (int q = 0; q < Queues; q++) begin
        owed_reg[q] <= owed_reg[q] + {2'd0, launch_fire[q]}
            - {2'd0, rec_fire && (rec_queue == q) && (rec_status != `GB_ST_DESC_ERROR)};
      end
      if (rec_fire && (rec_status != `GB_ST_DESC_ERROR))
        next_index_reg[rec_queue] <= rec_index + 1'b1;
    end
  end

  // Follow each queue's load from its launch to its record
  logic [Queues-1:0] load_rec_open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_rec_open_reg <= '0;
    end else begin
      if (rec_fire && (stat_req_data[`GB_REC_OPCODE] == `GB_OP_PARAM_LOAD)
          && (rec_status != `GB_ST_DESC_ERROR))
        load_rec_open_reg[rec_queue] <= 1'b0;
      if (load_valid && load_ready) load_rec_open_reg[load_queue] <= 1'b1;
    end
  end

  // Where each owed record sits
  logic [2:0] held[0:Queues-1];
  logic [1:0] own_state[0:Queues-1];
  logic [7:0] own_status[0:Queues-1];
  logic [7:0] own_opcode[0:Queues-1];
  logic own_holds[0:Queues-1];
  logic [31:0] cons[0:Queues-1];
  always_comb begin
    own_state[0]  = dut.g_queue[0].u_queue.own_state_reg;
    own_state[1]  = dut.g_queue[1].u_queue.own_state_reg;
    own_state[2]  = dut.g_queue[2].u_queue.own_state_reg;
    own_state[3]  = dut.g_queue[3].u_queue.own_state_reg;
    own_status[0] = dut.g_queue[0].u_queue.own_reg[7:0];
    own_status[1] = dut.g_queue[1].u_queue.own_reg[7:0];
    own_status[2] = dut.g_queue[2].u_queue.own_reg[7:0];
    own_status[3] = dut.g_queue[3].u_queue.own_reg[7:0];
    own_opcode[0] = dut.g_queue[0].u_queue.own_reg[23:16];
    own_opcode[1] = dut.g_queue[1].u_queue.own_reg[23:16];
    own_opcode[2] = dut.g_queue[2].u_queue.own_reg[23:16];
    own_opcode[3] = dut.g_queue[3].u_queue.own_reg[23:16];
    for (int q = 0; q < Queues; q++) begin
      own_holds[q] = (own_state[q] == 2'd1) || (own_state[q] == 2'd2);
      cons[q] = dut.q_cons[32*q+:32];
      held[q] = {1'b0, seq_count_reg[q]}
          + {2'd0, own_holds[q] && (own_status[q] != `GB_ST_DESC_ERROR)}
          + {2'd0, dut.u_stat.hold_reg && !dut.u_stat.sent_reg && (dut.u_stat.queue_reg == q)
                   && (dut.u_stat.data_reg[7:0] != `GB_ST_DESC_ERROR)};
    end
  end

  // Record indices held inside the unit
  logic [31:0] own_index     [0:Queues-1];
  logic [ 1:0] own_state_all [0:Queues-1];
  logic        writer_holds  [0:Queues-1];
  logic [31:0] writer_index;
  logic [ 7:0] writer_status;
  logic [ 7:0] writer_opcode;
  assign own_index[0]  = dut.g_queue[0].u_queue.own_reg[287:256];
  assign own_index[1]  = dut.g_queue[1].u_queue.own_reg[287:256];
  assign own_index[2]  = dut.g_queue[2].u_queue.own_reg[287:256];
  assign own_index[3]  = dut.g_queue[3].u_queue.own_reg[287:256];
  assign writer_index  = dut.u_stat.data_reg[287:256];
  assign writer_status = dut.u_stat.data_reg[7:0];
  assign writer_opcode = dut.u_stat.data_reg[23:16];
  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      writer_holds[q] = dut.u_stat.hold_reg && !dut.u_stat.sent_reg && (dut.u_stat.queue_reg == q)
          && (writer_status != `GB_ST_DESC_ERROR);
    end
  end

  // Count fetch errors that still owe their DESC_ERROR record
  logic [1:0] error_owed_reg[0:Queues-1];
  logic [Queues-1:0] error_taken;
  logic [Queues-1:0] error_pending;
  logic [Queues-1:0] fetch_out;
  logic [Queues-1:0] own_error;
  logic [Queues-1:0] stage_error;
  assign error_taken[0] = dut.g_queue[0].u_queue.fetch_failed && !dut.g_queue[0].u_queue.cmd_abort;
  assign error_taken[1] = dut.g_queue[1].u_queue.fetch_failed && !dut.g_queue[1].u_queue.cmd_abort;
  assign error_taken[2] = dut.g_queue[2].u_queue.fetch_failed && !dut.g_queue[2].u_queue.cmd_abort;
  assign error_taken[3] = dut.g_queue[3].u_queue.fetch_failed && !dut.g_queue[3].u_queue.cmd_abort;
  assign error_pending[0] = dut.g_queue[0].u_queue.err_pend_reg;
  assign error_pending[1] = dut.g_queue[1].u_queue.err_pend_reg;
  assign error_pending[2] = dut.g_queue[2].u_queue.err_pend_reg;
  assign error_pending[3] = dut.g_queue[3].u_queue.err_pend_reg;
  assign fetch_out[0] = dut.g_queue[0].u_queue.fetch_out_reg;
  assign fetch_out[1] = dut.g_queue[1].u_queue.fetch_out_reg;
  assign fetch_out[2] = dut.g_queue[2].u_queue.fetch_out_reg;
  assign fetch_out[3] = dut.g_queue[3].u_queue.fetch_out_reg;
  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      own_error[q] = (own_state[q] == 2'd2) && (own_status[q] == `GB_ST_DESC_ERROR);
      stage_error[q] = dut.u_stat.hold_reg && !dut.u_stat.sent_reg && (dut.u_stat.queue_reg == q)
          && (writer_status == `GB_ST_DESC_ERROR);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < Queues; q++) error_owed_reg[q] <= 2'd0;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        error_owed_reg[q] <= error_owed_reg[q] + {1'b0, error_taken[q]}
            - {1'b0, rec_fire && (rec_queue == q) && (rec_status == `GB_ST_DESC_ERROR)};
      end
    end
  end

  // Abort completion of each queue
  logic abort_done[0:Queues-1];
  assign abort_done[0] = dut.g_queue[0].u_queue.abort_done;
  assign abort_done[1] = dut.g_queue[1].u_queue.abort_done;
  assign abort_done[2] = dut.g_queue[2].u_queue.abort_done;
  assign abort_done[3] = dut.g_queue[3].u_queue.abort_done;

  always_comb begin
    if (rst_n && past_rst_n_reg) begin
      // End an abort only after the queue's load is done and recorded
      for (int q = 0; q < Queues; q++) begin
        if (abort_done[q]) assert (!load_open_reg[q] && (own_state[q] == 2'd0));
      end

      // Keep the owed records in descriptor order
      for (int q = 0; q < Queues; q++) begin
        if (writer_holds[q]) assert (writer_index == next_index_reg[q]);
        if (seq_count_reg[q] != 2'd0)
          assert (seq_head_reg[q] == next_index_reg[q] + {31'd0, writer_holds[q]});
        if (seq_count_reg[q] == 2'd2) assert (seq_next_reg[q] == seq_head_reg[q] + 32'd1);
        assert (seq_count_reg[q] != 2'd3);
        if (own_holds[q] && (own_status[q] != `GB_ST_DESC_ERROR)) begin
          assert (own_index[q] == next_index_reg[q] + {31'd0, writer_holds[q]});
          assert (seq_count_reg[q] == 2'd0);
        end
        if (own_holds[q] && (own_status[q] == `GB_ST_DESC_ERROR)) begin
          assert (own_index[q] == cons[q]);
          assert (cons[q] == next_index_reg[q] + {31'd0, writer_holds[q]});
          assert (seq_count_reg[q] == 2'd0);
        end
        if (own_state[q] == 2'd1) assert (load_open_reg[q] && (own_status[q] != `GB_ST_DESC_ERROR));
        if (own_state[q] != 2'd1) assert (!load_open_reg[q]);
        if (own_state[q] == 2'd3) begin
          assert (!dut.u_stat.hold_reg || (dut.u_stat.queue_reg == q));
          assert (seq_count_reg[q] == 2'd0);
        end

        // Hold the queue's launches until its load's record is written
        assert (load_rec_open_reg[q] == ((own_state[q] == 2'd1)
            || ((own_state[q] == 2'd2) && (own_opcode[q] == `GB_OP_PARAM_LOAD)
                && (own_status[q] != `GB_ST_DESC_ERROR))
            || ((own_state[q] == 2'd3) && dut.u_stat.hold_reg && !dut.u_stat.sent_reg
                && (writer_opcode == `GB_OP_PARAM_LOAD) && (writer_status != `GB_ST_DESC_ERROR))));
        if (own_state[q] == 2'd1) assert (own_opcode[q] == `GB_OP_PARAM_LOAD);
        if (dut.u_stat.hold_reg && (dut.u_stat.queue_reg == q) && (writer_opcode == `GB_OP_PARAM_LOAD))
          assert (own_state[q] == 2'd3);
        if (launch_fire[q]) assert (!load_rec_open_reg[q]);
      end
      if (dut.u_stat.hold_reg && !dut.u_stat.sent_reg && (writer_status == `GB_ST_DESC_ERROR))
        assert (writer_index == next_index_reg[dut.u_stat.queue_reg]);
      assert (stat_open_reg == (dut.u_stat.hold_reg && dut.u_stat.sent_reg));
      if (dut.u_stat.hold_reg) assert (dut.u_stat.data_reg[9:8] == dut.u_stat.queue_reg);
      if (own_state[0] != 2'd0) assert (dut.g_queue[0].u_queue.own_reg[9:8] == 2'd0);
      if (own_state[1] != 2'd0) assert (dut.g_queue[1].u_queue.own_reg[9:8] == 2'd1);
      if (own_state[2] != 2'd0) assert (dut.g_queue[2].u_queue.own_reg[9:8] == 2'd2);
      if (own_state[3] != 2'd0) assert (dut.g_queue[3].u_queue.own_reg[9:8] == 2'd3);
      assert (desc_open_reg == (dut.fetch_active_reg && !dut.fetch_req_reg));
      assert (!dut.fetch_req_reg || dut.fetch_active_reg);
      assert (!dut.u_stat.sent_reg || dut.u_stat.hold_reg);
      assert (dut.g_queue[0].u_queue.fetch_out_reg == (dut.fetch_active_reg && (dut.fetch_owner_reg == 2'd0)));
      assert (dut.g_queue[1].u_queue.fetch_out_reg == (dut.fetch_active_reg && (dut.fetch_owner_reg == 2'd1)));
      assert (dut.g_queue[2].u_queue.fetch_out_reg == (dut.fetch_active_reg && (dut.fetch_owner_reg == 2'd2)));
      assert (dut.g_queue[3].u_queue.fetch_out_reg == (dut.fetch_active_reg && (dut.fetch_owner_reg == 2'd3)));
      assert (seq_total <= 4'd2);

      // Every fetch error gets exactly one DESC_ERROR record
      for (int q = 0; q < Queues; q++) begin
        if (rec_fire && (rec_queue == q) && (rec_status == `GB_ST_DESC_ERROR))
          assert (error_owed_reg[q] != 2'd0);
        assert (error_owed_reg[q] == {1'b0, error_pending[q]} + {1'b0, own_error[q]}
            + {1'b0, stage_error[q]});
        if (error_pending[q]) assert (!fetch_out[q]);
      end

      // Serve some record source whenever one is waiting
      assert (dut.rec_rr_reg <= 3'd4);
      if (|dut.rec_req) assert (dut.rec_found);

      // Every descriptor that left the ring is held in exactly one place
      for (int q = 0; q < Queues; q++) begin
        assert (owed_reg[q] == held[q]);
        assert (cons[q] - next_index_reg[q] == {29'd0, owed_reg[q]});
      end

      // Records of a queue go out in descriptor order, once each
      if (rec_fire) a_order : assert (rec_index == next_index_reg[rec_queue]);
    end
  end

endmodule
