// Scratchpad
`include "gb_defs.vh"

module gb_spad #(
    parameter integer ROWS = `GB_SPAD_ROWS_FULL,
    parameter integer BANK_COEFS = `GB_BANK_COEFS
) (
    input  wire                                                                   clk,
    input  wire                                                                   rst_n,
    input  wire [                                           `GB_SPAD_NUM_REQ-1:0] req_valid,
    output wire [                                           `GB_SPAD_NUM_REQ-1:0] req_ready,
    input  wire [                                           `GB_SPAD_NUM_REQ-1:0] req_write,
    input  wire [                                `GB_SPAD_NUM_REQ*`GB_SLOT_W-1:0] req_slot,
    input  wire [`GB_SPAD_NUM_REQ*`GB_SPAD_GROUP_BANKS*BANK_COEFS*`GB_COEF_W-1:0] req_wdata,
    output wire [                                           `GB_SPAD_NUM_REQ-1:0] rsp_valid,
    output wire [`GB_SPAD_NUM_REQ*`GB_SPAD_GROUP_BANKS*BANK_COEFS*`GB_COEF_W-1:0] rsp_data
);

  localparam integer NumReq = `GB_SPAD_NUM_REQ;
  localparam integer Groups = `GB_SPAD_GROUPS;
  localparam integer LineW = `GB_SPAD_GROUP_BANKS * BANK_COEFS * `GB_COEF_W;
  localparam integer SlotW = `GB_SLOT_W;
  localparam integer RowW = $clog2(ROWS);
  localparam integer Banks = `GB_SPAD_GROUP_BANKS;
  localparam integer CoefW = `GB_COEF_W;
  localparam integer BankW = BANK_COEFS * CoefW;
  localparam integer SliceW = Banks * CoefW;

  wire [     NumReq*4-1:0] req_group;
  wire [NumReq*Groups-1:0] req_select;
  wire [  NumReq*RowW-1:0] req_row;

  // Grant stage
  reg  [Groups*NumReq-1:0] grant;
  reg  [       Groups-1:0] grant_valid;
  reg  [     Groups*4-1:0] grant_index;
  wire [       Groups-1:0] grant_write;
  wire [  Groups*RowW-1:0] grant_row;
  wire [       Groups-1:0] write_en;

  // Access stage
  reg  [       Groups-1:0] access_valid_reg;
  reg  [       Groups-1:0] access_write_reg;
  reg  [  Groups*RowW-1:0] access_row_reg;
  wire [ Groups*LineW-1:0] access_wdata;
  reg  [     Groups*4-1:0] access_owner_reg;

  // RAM output stage
  reg  [       Groups-1:0] read_valid_reg;
  reg  [     Groups*4-1:0] read_owner_reg;

  // Return stage
  reg  [       Groups-1:0] return_valid_reg;
  reg  [     Groups*4-1:0] return_owner_reg;
  wire [ Groups*LineW-1:0] return_data;

  reg  [       NumReq-1:0] rsp_valid_reg;
  reg  [       NumReq-1:0] rsp_hit;
  reg  [     NumReq*4-1:0] rsp_group;

  gb_spad_arb u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_group(req_group),
      .req_ready(req_ready)
  );

  // Decode each requester's group and row
  genvar ri;
  generate
    for (ri = 0; ri < NumReq; ri = ri + 1) begin : g_decode
      gb_spad_group u_group (
          .slot  (req_slot[ri*SlotW+:SlotW]),
          .group (req_group[ri*4+:4]),
          .select(req_select[ri*Groups+:Groups])
      );

      gb_spad_row #(
          .ROW_W(RowW)
      ) u_row (
          .slot(req_slot[ri*SlotW+:SlotW]),
          .row (req_row[ri*RowW+:RowW])
      );
    end
  endgenerate

  // Split the grants by group and encode them
  // The grants are formed from req_ready, not inside the arbiter, so that the
  // wide steering selects stay off the path from req_slot to req_ready.
  always @* begin : encode_grant
    integer g;
    integer r;

    for (g = 0; g < Groups; g = g + 1) begin
      grant_valid[g] = 1'b0;
      grant_index[g*4+:4] = 4'd0;
      for (r = 0; r < NumReq; r = r + 1) begin
        grant[g*NumReq+r] = req_ready[r] && req_select[r*Groups+g];
        if (grant[g*NumReq+r]) begin
          grant_valid[g] = 1'b1;
          grant_index[g*4+:4] = grant_index[g*4+:4] | r[3:0];
        end
      end
    end
  end

  // Steer the granted request to its group
  genvar si;
  generate
    for (si = 0; si < Groups; si = si + 1) begin : g_steer
      wire [3:0] index = grant_index[si*4+:4];

      assign grant_write[si] = req_write[index];
      assign grant_row[si*RowW+:RowW] = req_row[index*RowW+:RowW];
    end
  endgenerate

  // Register the grant
  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid_reg <= {Groups{1'b0}};
    end else begin
      access_valid_reg <= grant_valid;
    end
  end

  always @(posedge clk) begin : capture
    integer g;

    access_write_reg <= grant_write;
    access_owner_reg <= grant_index;
    for (g = 0; g < Groups; g = g + 1) begin
      if (grant_valid[g]) begin
        access_row_reg[g*RowW+:RowW] <= grant_row[g*RowW+:RowW];
      end
    end
  end

  // Capture write data only for a granted write
  assign write_en = grant_valid & grant_write;

  // Access the bank groups
  genvar gi;
  generate
    for (gi = 0; gi < Groups; gi = gi + 1) begin : g_group
      gb_spad_bank_group #(
          .ROWS      (ROWS),
          .ROW_W     (RowW),
          .BANK_COEFS(BANK_COEFS)
      ) u_bank_group (
          .clk    (clk),
          .en     (access_valid_reg[gi]),
          .write  (access_write_reg[gi]),
          .row    (access_row_reg[gi*RowW+:RowW]),
          .wdata  (access_wdata[gi*LineW+:LineW]),
          .capture(read_valid_reg[gi]),
          .rdata  (return_data[gi*LineW+:LineW])
      );
    end
  endgenerate

  // Track reads through the RAM and its output register
  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg   <= {Groups{1'b0}};
      return_valid_reg <= {Groups{1'b0}};
    end else begin
      read_valid_reg   <= access_valid_reg & ~access_write_reg;
      return_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_owner_reg   <= access_owner_reg;
    return_owner_reg <= read_owner_reg;
  end

  // Find the group that returns each requester's read
  always @* begin : route
    integer g;
    integer r;

    for (r = 0; r < NumReq; r = r + 1) begin
      rsp_hit[r] = 1'b0;
      rsp_group[r*4+:4] = 4'd0;
      for (g = 0; g < Groups; g = g + 1) begin
        if (return_valid_reg[g] && return_owner_reg[g*4+:4] == r[3:0]) begin
          rsp_hit[r] = 1'b1;
          rsp_group[r*4+:4] = rsp_group[r*4+:4] | g[3:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= {NumReq{1'b0}};
    end else begin
      rsp_valid_reg <= rsp_hit;
    end
  end

  // Hide responses while reset is asserted
  assign rsp_valid = rsp_valid_reg & {NumReq{rst_n}};

  // Steer write data and read data in slices of one coefficient per bank
  genvar ci;
  genvar bi;
  genvar pi;
  generate
    for (ci = 0; ci < BANK_COEFS; ci = ci + 1) begin : g_slice
      wire [NumReq*SliceW-1:0] slice_req_wdata;
      wire [Groups*SliceW-1:0] slice_access_wdata;
      wire [Groups*SliceW-1:0] slice_return_data;
      wire [NumReq*SliceW-1:0] slice_rsp_data;

      // Gather coefficient ci of every bank
      for (bi = 0; bi < Banks; bi = bi + 1) begin : g_bank
        localparam integer LineBit = bi * BankW + ci * CoefW;
        localparam integer SliceBit = bi * CoefW;

        for (pi = 0; pi < NumReq; pi = pi + 1) begin : g_req
          assign slice_req_wdata[pi*SliceW+SliceBit+:CoefW] = req_wdata[pi*LineW+LineBit+:CoefW];
          assign rsp_data[pi*LineW+LineBit+:CoefW] = slice_rsp_data[pi*SliceW+SliceBit+:CoefW];
        end

        for (pi = 0; pi < Groups; pi = pi + 1) begin : g_group
          assign access_wdata[pi*LineW+LineBit+:CoefW] = slice_access_wdata[pi*SliceW+SliceBit+:CoefW];
          assign slice_return_data[pi*SliceW+SliceBit+:CoefW] = return_data[pi*LineW+LineBit+:CoefW];
        end
      end

      gb_spad_slice #(
          .SLICE_W(SliceW)
      ) u_slice (
          .clk         (clk),
          .write_en    (write_en),
          .grant_index (grant_index),
          .req_wdata   (slice_req_wdata),
          .access_wdata(slice_access_wdata),
          .rsp_hit     (rsp_hit),
          .rsp_group   (rsp_group),
          .return_data (slice_return_data),
          .rsp_data    (slice_rsp_data)
      );
    end
  endgenerate

endmodule
