// Job queue state, prefetch and own records
`include "gb_defs.vh"

module gb_cmd_queue #(
    parameter integer QUEUE_ID = 0
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [          63:0] cycle,
    // Register writes
    input  wire                  wr_base_lo,
    input  wire                  wr_base_hi,
    input  wire                  wr_size,
    input  wire                  wr_prod,
    input  wire                  wr_ctrl,
    input  wire [          31:0] wr_data,
    input  wire                  ring_ready,
    // Register reads
    output wire [          63:0] base,
    output wire [           4:0] size,
    output wire [          31:0] prod,
    output wire [          31:0] cons,
    output wire [           4:0] status,
    // Descriptor fetch
    output wire                  fetch_req,
    output wire [          63:0] fetch_addr,
    input  wire                  fetch_grant,
    input  wire                  fetch_rsp_valid,
    input  wire [`GB_DESC_W-1:0] fetch_rsp_data,
    input  wire [           1:0] fetch_rsp_resp,
    // Launch
    input  wire                  ctx_free,
    input  wire                  queue_busy,
    output wire                  launch_ready,
    output wire [           1:0] launch_kind,
    output wire [`GB_DESC_W-1:0] launch_desc,
    input  wire                  launch_fire,
    output reg                   abort_pulse,
    // Parameter load completion
    input  wire                  load_done_valid,
    input  wire [  `GB_ST_W-1:0] load_done_status,
    input  wire [          31:0] load_done_detail,
    input  wire [ `GB_GEN_W-1:0] load_done_gen,
    // Own records
    output wire                  own_valid,
    output wire [         287:0] own_record,
    output wire                  own_irq,
    input  wire                  own_take,
    input  wire                  rec_busy,
    output reg                   stopped_pulse
);

  localparam integer DescW = `GB_DESC_W;
  localparam integer RecW = 288;

  // Queue states
  localparam [1:0] StRunning = 2'd0;
  localparam [1:0] StPaused = 2'd1;
  localparam [1:0] StDraining = 2'd2;
  localparam [1:0] StAborting = 2'd3;

  // Launch kinds
  localparam [1:0] KindJob = 2'd0;
  localparam [1:0] KindLoad = 2'd1;
  localparam [1:0] KindReject = 2'd2;

  // Own record states
  localparam [1:0] OwnNone = 2'd0;
  localparam [1:0] OwnWaitLoad = 2'd1;
  localparam [1:0] OwnReady = 2'd2;
  localparam [1:0] OwnWriting = 2'd3;

  reg  [     63:6] base_reg;
  reg  [      4:0] size_reg;
  reg  [     31:0] prod_reg;
  reg  [     31:0] cons_reg;
  reg  [      1:0] state_reg;
  reg              fetch_error_reg;
  reg  [     31:0] target_reg;
  reg              settle_reg;

  reg              desc_valid_reg;
  reg  [DescW-1:0] desc_reg;
  reg              fetch_out_reg;
  reg              fetch_drop_reg;
  reg              err_pend_reg;
  reg  [      1:0] err_resp_reg;

  reg  [      1:0] own_state_reg;
  reg  [ RecW-1:0] own_reg;
  reg              own_irq_reg;

  // Decode the buffered descriptor
  wire [      7:0] opcode = desc_reg[`GB_DESC_OPCODE];
  wire             is_job = (opcode == `GB_OP_KS) || (opcode == `GB_OP_ROT);
  wire             is_load = (opcode == `GB_OP_PARAM_LOAD);
  wire             fence = desc_reg[`GB_DESC_FENCE];
  wire             state_launches = (state_reg == StRunning) || (state_reg == StDraining);
  wire             blocked = (own_state_reg != OwnNone) || err_pend_reg;

  assign launch_ready = desc_valid_reg && state_launches && !blocked &&
      (is_job ? (ctx_free && (!fence || !queue_busy)) : !queue_busy);
  assign launch_kind = is_job ? KindJob : (is_load ? KindLoad : KindReject);
  assign launch_desc = desc_reg;

  // Fetch the entry at the consumer index
  wire [31:0] index_mask = ~(32'hFFFF_FFFF << size_reg);
  wire        fetch_allowed = (state_reg == StRunning) ||
      ((state_reg == StDraining) && (cons_reg != target_reg));
  assign fetch_req = fetch_allowed && (prod_reg != cons_reg) && !desc_valid_reg &&
      !fetch_out_reg && !err_pend_reg && (size_reg != 5'd0);
  assign fetch_addr = {base_reg, 6'd0} + {26'd0, cons_reg & index_mask, 6'd0};

  // Pick the highest command bit
  wire cmd_run = wr_ctrl && (wr_data[3:0] == 4'b0001);
  wire cmd_pause = wr_ctrl && (wr_data[3:1] == 3'b001);
  wire cmd_drain = wr_ctrl && (wr_data[3:2] == 2'b01);
  wire cmd_abort = wr_ctrl && wr_data[3];

  wire       quiet = !queue_busy && !fetch_out_reg && (own_state_reg == OwnNone) &&
      !err_pend_reg && !rec_busy;
  wire       drain_done = (state_reg == StDraining) && (cons_reg == target_reg) &&
      !desc_valid_reg && quiet;
  wire abort_done = (state_reg == StAborting) && settle_reg && quiet;
  wire fetch_failed = fetch_rsp_valid && !fetch_drop_reg && (fetch_rsp_resp != `GB_RESP_OKAY);

  // Step the queue state
  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= 58'd0;
      size_reg <= 5'd0;
      prod_reg <= 32'd0;
      cons_reg <= 32'd0;
      state_reg <= StPaused;
      fetch_error_reg <= 1'b0;
      target_reg <= 32'd0;
      settle_reg <= 1'b0;
      abort_pulse <= 1'b0;
      stopped_pulse <= 1'b0;
    end else begin
      abort_pulse <= 1'b0;
      stopped_pulse <= 1'b0;
      settle_reg <= (state_reg == StAborting);

      if (wr_base_lo) base_reg[31:6] <= wr_data[31:6];
      if (wr_base_hi) base_reg[63:32] <= wr_data;
      if (wr_size && (wr_data[4:0] >= 5'd1) && (wr_data[4:0] <= 5'd16)) size_reg <= wr_data[4:0];
      if (wr_prod) prod_reg <= wr_data;
      if (launch_fire) cons_reg <= cons_reg + 1'b1;

      if (fetch_failed && !cmd_abort) begin
        if (state_reg != StAborting) state_reg <= StPaused;
        fetch_error_reg <= 1'b1;
        stopped_pulse   <= 1'b1;
      end else if (drain_done || abort_done) begin
        state_reg <= StPaused;
        stopped_pulse <= 1'b1;
      end

      if (cmd_abort) begin
        if (state_reg != StAborting) begin
          state_reg   <= StAborting;
          abort_pulse <= 1'b1;
        end
      end else if (cmd_drain) begin
        if (((state_reg == StRunning) || (state_reg == StPaused)) && (size_reg != 5'd0) && ring_ready) begin
          state_reg <= StDraining;
          target_reg <= prod_reg;
          fetch_error_reg <= 1'b0;
        end
      end else if (cmd_pause) begin
        if (state_launches) state_reg <= StPaused;
      end else if (cmd_run) begin
        if (((state_reg == StPaused) || (state_reg == StDraining)) && (size_reg != 5'd0) && ring_ready) begin
          state_reg <= StRunning;
          fetch_error_reg <= 1'b0;
        end
      end
    end
  end

  // Buffer the prefetched descriptor
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid_reg <= 1'b0;
      fetch_out_reg  <= 1'b0;
      fetch_drop_reg <= 1'b0;
      err_pend_reg   <= 1'b0;
      err_resp_reg   <= 2'd0;
    end else begin
      if (fetch_grant) begin
        fetch_out_reg  <= 1'b1;
        fetch_drop_reg <= 1'b0;
      end
      if (fetch_rsp_valid) begin
        fetch_out_reg <= 1'b0;
        if (!fetch_drop_reg && (fetch_rsp_resp == `GB_RESP_OKAY) && !cmd_abort) begin
          desc_valid_reg <= 1'b1;
        end
        if (fetch_failed && !cmd_abort) begin
          err_pend_reg <= 1'b1;
          err_resp_reg <= fetch_rsp_resp;
        end
      end
      if (launch_fire) desc_valid_reg <= 1'b0;
      if (cmd_abort && (state_reg != StAborting)) begin
        desc_valid_reg <= 1'b0;
        fetch_drop_reg <= fetch_out_reg && !fetch_rsp_valid;
      end
      if (err_pend_reg && (own_state_reg == OwnNone) && !queue_busy) err_pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fetch_rsp_valid && !fetch_drop_reg && (fetch_rsp_resp == `GB_RESP_OKAY)) begin
      desc_reg <= fetch_rsp_data;
    end
  end

  // Build the own record
  wire [RecW-1:0] launch_record = {
    cons_reg,
    cycle,
    cycle,
    32'd0,
    32'd0,
    desc_reg[`GB_DESC_HOST_TAG],
    8'd0,
    opcode,
    3'd0,
    desc_reg[`GB_DESC_SLOT],
    QUEUE_ID[1:0],
    is_load ? `GB_ST_OK : `GB_ST_BAD_OPCODE
  };

  wire [RecW-1:0] error_record = {
    cons_reg,
    cycle,
    cycle,
    28'd0,
    `GB_PORT_CT,
    err_resp_reg,
    32'd0,
    32'd0,
    8'd0,
    8'd0,
    3'd0,
    3'd0,
    QUEUE_ID[1:0],
    `GB_ST_DESC_ERROR
  };

  // Step the own record. It stays owned until the record stage has written it,
  // because the next descriptor of the queue waits for the write and not for the
  // hand-over.
  always @(posedge clk) begin
    if (!rst_n) begin
      own_state_reg <= OwnNone;
      own_irq_reg   <= 1'b0;
    end else begin
      if (launch_fire && (launch_kind != KindJob)) begin
        own_state_reg <= is_load ? OwnWaitLoad : OwnReady;
        own_irq_reg   <= desc_reg[`GB_DESC_IRQ];
      end else if (err_pend_reg && (own_state_reg == OwnNone) && !queue_busy) begin
        own_state_reg <= OwnReady;
        own_irq_reg   <= 1'b0;
      end else if ((own_state_reg == OwnWaitLoad) && load_done_valid) begin
        own_state_reg <= OwnReady;
      end else if ((own_state_reg == OwnReady) && own_take) begin
        own_state_reg <= OwnWriting;
      end else if ((own_state_reg == OwnWriting) && !rec_busy) begin
        own_state_reg <= OwnNone;
      end
    end
  end

  always @(posedge clk) begin
    if (launch_fire && (launch_kind != KindJob)) begin
      own_reg <= launch_record;
    end else if (err_pend_reg && (own_state_reg == OwnNone) && !queue_busy) begin
      own_reg <= error_record;
    end else if ((own_state_reg == OwnWaitLoad) && load_done_valid) begin
      own_reg[`GB_REC_STATUS] <= load_done_status;
      own_reg[`GB_REC_GEN] <= load_done_gen;
      own_reg[`GB_REC_DETAIL] <= load_done_detail;
      own_reg[`GB_REC_END] <= cycle;
    end
  end

  assign own_valid = (own_state_reg == OwnReady);
  assign own_record = own_reg;
  assign own_irq = own_irq_reg;

  // Publish registers
  assign base = {base_reg, 6'd0};
  assign size = size_reg;
  assign prod = prod_reg;
  assign cons = cons_reg;
  assign status = {
    fetch_error_reg,
    state_reg == StAborting,
    state_reg == StDraining,
    state_reg == StPaused,
    state_reg == StRunning
  };

endmodule
