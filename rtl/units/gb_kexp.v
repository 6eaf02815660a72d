// Key expansion
`include "gb_defs.vh"

module gb_kexp #(
    parameter integer LANES = 24
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  cmd_valid,
    output wire                  cmd_ready,
    input  wire [ `GB_KXC_W-1:0] cmd_data,
    output wire                  done_valid,
    output wire [ `GB_TAG_W-1:0] done_tag,
    output wire                  spad_wr_req_valid,
    input  wire                  spad_wr_req_ready,
    output wire [`GB_SLOT_W-1:0] spad_wr_req_slot,
    output wire [`GB_LINE_W-1:0] spad_wr_req_wdata
);

  localparam integer LaneW = $clog2(LANES);
  localparam integer RowW = LaneW + 1;
  localparam integer Banks = `GB_SPAD_GROUP_BANKS;
  localparam integer BankW = `GB_BANK_W;
  localparam integer SlotW = `GB_SLOT_W;
  localparam integer TagW = `GB_TAG_W;
  localparam [LANES-1:0] NoLane = {LANES{1'b0}};
  localparam [LANES-1:0] AllLanes = {LANES{1'b1}};

  // Command
  wire [      LANES-1:0] lane_idle;
  reg  [      LANES-1:0] free_reg;
  wire [      LANES-1:0] start_select = free_reg & (~free_reg + 1'b1);
  wire                   cmd_fire = cmd_valid && cmd_ready;
  wire [         1599:0] start_state;

  // Lane outputs
  wire [ LANES*TagW-1:0] lane_tag;
  wire [      LANES-1:0] seg_request;
  wire [    LANES*3-1:0] seg_bank;
  wire [      LANES-1:0] seg_buffer;
  wire [LANES*BankW-1:0] seg_data;
  wire [      LANES-1:0] seg_grant;
  wire [      LANES-1:0] line_ready;
  wire [      LANES-1:0] line_buffer;
  wire [LANES*SlotW-1:0] line_slot;
  wire [      LANES-1:0] line_last;
  wire [      LANES-1:0] line_grant;
  wire [      LANES-1:0] line_take;
  wire [      LANES-1:0] line_sent;

  // Segment write buses
  wire [      LANES-1:0] first_grant;
  reg  [      LANES-1:0] second_pool;
  wire [      LANES-1:0] second_grant = second_pool & (~second_pool + 1'b1);
  reg  [            2:0] first_bank;
  reg  [            2:0] second_bank;
  reg  [       RowW-1:0] first_row;
  reg  [       RowW-1:0] second_row;
  reg  [      BankW-1:0] first_data;
  reg  [      BankW-1:0] second_data;
  reg  [            1:0] bus_valid_reg;
  reg  [            2:0] bus0_bank_reg;
  reg  [            2:0] bus1_bank_reg;
  reg  [       RowW-1:0] bus0_row_reg;
  reg  [       RowW-1:0] bus1_row_reg;
  reg  [      BankW-1:0] bus0_data_reg;
  reg  [      BankW-1:0] bus1_data_reg;

  // Line read-out
  wire                   read_enable;
  reg  [       RowW-1:0] read_row;
  reg  [      SlotW-1:0] read_slot;
  reg                    read_last;
  reg                    out_valid_reg;
  reg  [      LANES-1:0] out_lane_reg;
  reg  [      SlotW-1:0] out_slot_reg;
  reg                    out_last_reg;
  reg  [       TagW-1:0] read_tag;
  reg  [       TagW-1:0] out_tag_reg;
  reg                    done_valid_reg;
  reg  [       TagW-1:0] done_tag_reg;
  wire                   out_sent = out_valid_reg && spad_wr_req_ready;

  // Offer a lane one cycle after it goes idle. A lane goes idle in the cycle
  // in which its last segment is granted, so its idle flag passes the segment
  // arbiters of every lane and cannot reach the port within the cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= AllLanes;
    end else begin
      free_reg <= lane_idle & ~(start_select &{LANES{cmd_fire}});
    end
  end

  assign cmd_ready = rst_n && (free_reg != NoLane);

  // Absorb seed || keyset || digit with the SHAKE128 padding in one block
  assign start_state = {
    256'd0,
    8'h80,
    1056'd0,
    8'h1F,
    cmd_data[`GB_KXC_DIGIT],
    cmd_data[`GB_KXC_KEYSET],
    cmd_data[`GB_KXC_SEED]
  };

  // Lanes
  genvar li;
  generate
    for (li = 0; li < LANES; li = li + 1) begin : g_lane
      gb_kexp_lane u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (cmd_fire && start_select[li]),
          .start_state   (start_state),
          .start_q       (cmd_data[`GB_KXC_Q]),
          .start_logn    (cmd_data[`GB_KXC_LOGN]),
          .start_slot    (cmd_data[`GB_KXC_DST_SLOT]),
          .start_tag     (cmd_data[`GB_KXC_TAG]),
          .idle          (lane_idle[li]),
          .tag           (lane_tag[li*TagW+:TagW]),
          .seg_req_valid (seg_request[li]),
          .seg_req_bank  (seg_bank[li*3+:3]),
          .seg_req_buffer(seg_buffer[li]),
          .seg_req_data  (seg_data[li*BankW+:BankW]),
          .seg_grant     (seg_grant[li]),
          .line_ready    (line_ready[li]),
          .line_buffer   (line_buffer[li]),
          .line_slot     (line_slot[li*SlotW+:SlotW]),
          .line_last     (line_last[li]),
          .line_take     (line_take[li]),
          .line_sent     (line_sent[li])
      );
    end
  endgenerate

  // Pick two segment writes to different banks, the first round-robin
  gb_kexp_rr #(
      .WIDTH(LANES)
  ) u_seg_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(seg_request),
      .advance(1'b1),
      .grant  (first_grant)
  );

  always @* begin : select_segments
    integer l;

    first_bank = 3'd0;
    first_row  = {RowW{1'b0}};
    first_data = {BankW{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      first_bank = first_bank | (seg_bank[l*3+:3] & {3{first_grant[l]}});
      first_row  = first_row | ({l[LaneW-1:0], seg_buffer[l]} & {RowW{first_grant[l]}});
      first_data = first_data | (seg_data[l*BankW+:BankW] & {BankW{first_grant[l]}});
    end
    for (l = 0; l < LANES; l = l + 1) begin
      second_pool[l] = seg_request[l] && !first_grant[l] && (seg_bank[l*3+:3] != first_bank);
    end
    second_bank = 3'd0;
    second_row  = {RowW{1'b0}};
    second_data = {BankW{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      second_bank = second_bank | (seg_bank[l*3+:3] & {3{second_grant[l]}});
      second_row  = second_row | ({l[LaneW-1:0], seg_buffer[l]} & {RowW{second_grant[l]}});
      second_data = second_data | (seg_data[l*BankW+:BankW] & {BankW{second_grant[l]}});
    end
  end

  assign seg_grant = first_grant | second_grant;

  // Register both buses
  always @(posedge clk) begin
    if (!rst_n) begin
      bus_valid_reg <= 2'b00;
    end else begin
      bus_valid_reg <= {second_grant != NoLane, first_grant != NoLane};
    end
  end

  always @(posedge clk) begin
    bus0_bank_reg <= first_bank;
    bus1_bank_reg <= second_bank;
    bus0_row_reg  <= first_row;
    bus1_row_reg  <= second_row;
    if (first_grant != NoLane) begin
      bus0_data_reg <= first_data;
    end
    if (second_grant != NoLane) begin
      bus1_data_reg <= second_data;
    end
  end

  // Line buffer banks, one per 32-coefficient segment
  genvar bi;
  generate
    for (bi = 0; bi < Banks; bi = bi + 1) begin : g_bank
      wire bus0_hit = bus_valid_reg[0] && (bus0_bank_reg == bi);
      wire bus1_hit = bus_valid_reg[1] && (bus1_bank_reg == bi);

      gb_ram_1r1w #(
          .WIDTH (BankW),
          .DEPTH (2 * LANES),
          .ADDR_W(RowW)
      ) u_ram (
          .clk    (clk),
          .rd_en  (read_enable),
          .rd_addr(read_row),
          .rd_data(spad_wr_req_wdata[bi*BankW+:BankW]),
          .wr_en  (bus0_hit || bus1_hit),
          .wr_addr(bus0_hit ? bus0_row_reg : bus1_row_reg),
          .wr_data(bus0_hit ? bus0_data_reg : bus1_data_reg)
      );
    end
  endgenerate

  // Read a finished line only into an empty output, which keeps the
  // scratchpad grant out of the RAM read path.
  gb_kexp_rr #(
      .WIDTH(LANES)
  ) u_line_rr (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(line_ready),
      .advance(!out_valid_reg),
      .grant  (line_grant)
  );

  assign read_enable = !out_valid_reg && (line_grant != NoLane);
  assign line_take   = line_grant & {LANES{!out_valid_reg}};
  assign line_sent   = out_lane_reg & {LANES{out_sent}};

  always @* begin : select_line
    integer l;

    read_row  = {RowW{1'b0}};
    read_slot = {SlotW{1'b0}};
    read_last = 1'b0;
    read_tag  = {TagW{1'b0}};
    for (l = 0; l < LANES; l = l + 1) begin
      read_row  = read_row | ({l[LaneW-1:0], line_buffer[l]} & {RowW{line_grant[l]}});
      read_slot = read_slot | (line_slot[l*SlotW+:SlotW] & {SlotW{line_grant[l]}});
      read_last = read_last | (line_last[l] && line_grant[l]);
      read_tag  = read_tag | (lane_tag[l*TagW+:TagW] & {TagW{line_grant[l]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      done_valid_reg <= 1'b0;
    end else begin
      if (read_enable) begin
        out_valid_reg <= 1'b1;
      end else if (out_sent) begin
        out_valid_reg <= 1'b0;
      end
      done_valid_reg <= out_sent && out_last_reg;
    end
  end

  always @(posedge clk) begin
    if (read_enable) begin
      out_lane_reg <= line_grant;
      out_slot_reg <= read_slot;
      out_last_reg <= read_last;
      out_tag_reg  <= read_tag;
    end
    if (out_sent) begin
      done_tag_reg <= out_tag_reg;
    end
  end

  assign spad_wr_req_valid = out_valid_reg && rst_n;
  assign spad_wr_req_slot  = out_slot_reg;
  assign done_valid        = done_valid_reg && rst_n;
  assign done_tag          = done_tag_reg;

endmodule
