// Status ring writer
`include "gb_defs.vh"

module gb_cmd_stat (
    input  wire                      clk,
    input  wire                      rst_n,
    // Register writes
    input  wire                      wr_base_lo,
    input  wire                      wr_base_hi,
    input  wire                      wr_size,
    input  wire                      wr_cons,
    input  wire [              31:0] wr_data,
    // Register reads
    output wire [              63:0] base,
    output wire [               4:0] size,
    output wire [              31:0] prod,
    output wire [              31:0] cons,
    // Records to write
    input  wire                      rec_valid,
    output wire                      rec_ready,
    input  wire [             287:0] rec_data,
    input  wire [               1:0] rec_queue,
    input  wire                      rec_irq,
    output wire [`GB_NUM_QUEUES-1:0] rec_busy,
    // Status client of the DMA
    output wire                      stat_req_valid,
    input  wire                      stat_req_ready,
    output wire [              63:0] stat_req_addr,
    output wire [    `GB_DESC_W-1:0] stat_req_data,
    input  wire                      stat_done_valid,
    input  wire [               1:0] stat_done_resp,
    // Interrupt events
    output reg                       written_irq,
    output reg                       written_error,
    output reg                       written_job_ok,
    output wire                      ring_full_wait
);

  localparam integer RecW = 288;

  reg  [    63:6] base_reg;
  reg  [     4:0] size_reg;
  reg  [    31:0] prod_reg;
  reg  [    31:0] cons_reg;

  reg             hold_reg;
  reg             sent_reg;
  // The PHASE bit of a record is replaced at the write.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [RecW-1:0] data_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [     1:0] queue_reg;
  reg             irq_reg;

  // Check for room, counting an S_CONS ahead of S_PROD as room
  wire [    31:0] used = prod_reg - cons_reg;
  wire [    32:0] entries = 33'd1 << size_reg;
  wire            full = ({1'b0, used} >= entries) && !used[31];
  wire [    31:0] index_mask = ~(32'hFFFF_FFFF << size_reg);
  wire            phase = !prod_reg[size_reg];

  assign rec_ready = rst_n && !hold_reg;
  assign stat_req_valid = rst_n && hold_reg && !sent_reg && !full;
  assign stat_req_addr = {base_reg, 6'd0} + {26'd0, prod_reg & index_mask, 6'd0};
  assign stat_req_data = {{(`GB_DESC_W - RecW) {1'b0}}, data_reg[RecW-1:32], phase, data_reg[30:0]};
  assign ring_full_wait = hold_reg && !sent_reg && full;

  genvar gq;
  generate
    for (gq = 0; gq < `GB_NUM_QUEUES; gq = gq + 1) begin : g_busy
      assign rec_busy[gq] = hold_reg && (queue_reg == gq);
    end
  endgenerate

  // Hold one record until its write is done
  wire [7:0] status = data_reg[`GB_REC_STATUS];
  wire [7:0] opcode = data_reg[`GB_REC_OPCODE];
  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= 58'd0;
      size_reg <= 5'd0;
      prod_reg <= 32'd0;
      cons_reg <= 32'd0;
      hold_reg <= 1'b0;
      sent_reg <= 1'b0;
      queue_reg <= 2'd0;
      irq_reg <= 1'b0;
      written_irq <= 1'b0;
      written_error <= 1'b0;
      written_job_ok <= 1'b0;
    end else begin
      written_irq <= 1'b0;
      written_error <= 1'b0;
      written_job_ok <= 1'b0;
      if (wr_base_lo) base_reg[31:6] <= wr_data[31:6];
      if (wr_base_hi) base_reg[63:32] <= wr_data;
      if (wr_size && (wr_data[4:0] >= 5'd1) && (wr_data[4:0] <= 5'd16)) size_reg <= wr_data[4:0];
      if (wr_cons) cons_reg <= wr_data;

      if (rec_valid && rec_ready) begin
        hold_reg  <= 1'b1;
        sent_reg  <= 1'b0;
        queue_reg <= rec_queue;
        irq_reg   <= rec_irq;
      end
      if (stat_req_valid && stat_req_ready) sent_reg <= 1'b1;
      if (hold_reg && sent_reg && stat_done_valid) begin
        hold_reg <= 1'b0;
        sent_reg <= 1'b0;
        prod_reg <= prod_reg + 1'b1;
        written_irq <= irq_reg;
        written_error <= (status != `GB_ST_OK) || (stat_done_resp != `GB_RESP_OKAY);
        written_job_ok <= (status == `GB_ST_OK) &&
            ((opcode == `GB_OP_KS) || (opcode == `GB_OP_ROT));
      end
    end
  end

  always @(posedge clk) begin
    if (rec_valid && rec_ready) data_reg <= rec_data;
  end

  assign base = {base_reg, 6'd0};
  assign size = size_reg;
  assign prod = prod_reg;
  assign cons = cons_reg;

endmodule
