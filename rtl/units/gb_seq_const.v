// Sequencer job constant table
`include "gb_defs.vh"

module gb_seq_const (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        hdr_start,
    input  wire                        load_start,
    input  wire                        stop,
    input  wire [                 2:0] pslot,
    input  wire                        pimage,
    input  wire [                 3:0] keyset,
    input  wire [                 3:0] keydirs,
    input  wire [     `GB_BASIS_W-1:0] limbs,
    input  wire [     `GB_BASIS_W-1:0] level,
    input  wire [     `GB_BASIS_W-1:0] nq,
    input  wire [                 3:0] specials,
    output wire                        prd_req_valid,
    input  wire                        prd_req_ready,
    output wire [                 2:0] prd_req_slot,
    output wire                        prd_req_image,
    output wire [  `GB_PRD_KIND_W-1:0] prd_req_kind,
    output wire [     `GB_BASIS_W-1:0] prd_req_index_a,
    output wire [     `GB_BASIS_W-1:0] prd_req_index_b,
    input  wire                        prd_rsp_valid,
    input  wire [  `GB_PRD_DATA_W-1:0] prd_rsp_data,
    output wire                        hdr_done,
    output wire [  `GB_PRD_DATA_W-1:0] hdr_data,
    output wire [  `GB_PRD_DATA_W-1:0] keydir_data,
    output wire                        keys_differ,
    input  wire [                 2:0] key_rd_index,
    output wire [`GB_BBASE_PAGE_W-1:0] key_rd_data,
    input  wire [                 2:0] galois_rd_index,
    output wire [    `GB_GALOIS_W-1:0] galois_rd_data,
    output wire                        const_ready,
    output wire                        quiet,
    input  wire [                 4:0] lookup_req,
    input  wire [   5*`GB_BASIS_W-1:0] lookup_pos,
    output wire [                 4:0] lookup_grant,
    output wire [               508:0] lookup_data
);

  reg hdr_done_reg;
  reg [`GB_PRD_DATA_W-1:0] hdr_data_reg;
  reg [`GB_PRD_DATA_W-1:0] keydir_data_reg;

  assign hdr_done = hdr_done_reg;
  assign hdr_data = hdr_data_reg;
  assign keydir_data = keydir_data_reg;

  localparam integer ROW_W = 509;

  localparam [1:0] MODE_IDLE = 2'd0;
  localparam [1:0] MODE_HDR = 2'd1;
  localparam [1:0] MODE_LOAD = 2'd2;

  localparam [2:0] FLD_Q = 3'd0;
  localparam [2:0] FLD_MU = 3'd1;
  localparam [2:0] FLD_PSI = 3'd2;
  localparam [2:0] FLD_PSI_INV = 3'd3;
  localparam [2:0] FLD_SEED = 3'd4;
  localparam [2:0] FLD_PINV = 3'd5;
  localparam [2:0] FLD_PMOD = 3'd6;
  localparam [2:0] FLD_TABLE = 3'd7;

  reg [1:0] mode_reg;
  reg [3:0] hdr_step_reg;
  reg [3:0] hdr_entry_reg;
  reg keys_differ_reg;
  reg [`GB_BASIS_W-1:0] pos_reg;
  reg [2:0] field_reg;
  reg issued_all_reg;
  reg [`GB_BASIS_W-1:0] written_reg;
  reg ready_reg;

  reg [1:0] pipe_valid_reg;
  reg [2:0] pipe_field_reg[0:1];
  reg [`GB_BASIS_W-1:0] pipe_pos_reg[0:1];
  reg [1:0] pipe_last_reg;
  reg [1:0] pipe_hdr_reg;
  reg [3:0] pipe_step_reg[0:1];

  reg [ROW_W-1:0] row_reg;

  wire [`GB_BASIS_W-1:0] positions = limbs + {2'd0, specials};
  wire q_pos = (pos_reg < limbs);
  wire [`GB_BASIS_W-1:0] basis = q_pos ? pos_reg : (nq + (pos_reg - limbs));
  wire field_last = q_pos ? (field_reg == FLD_TABLE) : (field_reg == FLD_SEED);
  reg [`GB_PRD_KIND_W-1:0] kind;

  wire hdr_req = (mode_reg == MODE_HDR) && !issued_all_reg;
  wire load_req = (mode_reg == MODE_LOAD) && !issued_all_reg && !stop;
  wire req_fire = prd_req_valid && prd_req_ready;
  wire rsp_last = pipe_valid_reg[1] && pipe_last_reg[1] && !pipe_hdr_reg[1];
  reg [ROW_W-1:0] row_next;

  // Map the field to a constant kind
  always @(*) begin
    case (field_reg)
      FLD_Q: kind = `GB_PRD_Q;
      FLD_MU: kind = `GB_PRD_MU;
      FLD_PSI: kind = `GB_PRD_PSI;
      FLD_PSI_INV: kind = `GB_PRD_PSI_INV;
      FLD_SEED: kind = `GB_PRD_SEED;
      FLD_PINV: kind = `GB_PRD_PINV;
      FLD_PMOD: kind = `GB_PRD_PMOD;
      default: kind = `GB_PRD_TABLE;
    endcase
  end

  assign prd_req_valid = hdr_req || load_req;
  assign prd_req_slot  = pslot;
  assign prd_req_image = pimage;
  // Read the header, then the key directory entry of every key set of the job
  wire hdr_last = (hdr_step_reg == keydirs);

  assign prd_req_kind = hdr_req ? ((hdr_step_reg != 4'd0) ? `GB_PRD_KEYDIR : `GB_PRD_HEADER) : kind;
  assign prd_req_index_a = hdr_req ? ((hdr_step_reg != 4'd0) ? {2'd0, hdr_entry_reg} :
                                                              {`GB_BASIS_W{1'b0}}) :
                           (field_reg == FLD_TABLE) ? level : basis;
  assign prd_req_index_b = (field_reg == FLD_TABLE) ? pos_reg : {`GB_BASIS_W{1'b0}};

  // Issue the reads in order
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg       <= MODE_IDLE;
      hdr_step_reg   <= 4'd0;
      pos_reg        <= {`GB_BASIS_W{1'b0}};
      field_reg      <= FLD_Q;
      issued_all_reg <= 1'b0;
    end else if (hdr_start) begin
      mode_reg       <= MODE_HDR;
      hdr_step_reg   <= 4'd0;
      hdr_entry_reg  <= keyset;
      issued_all_reg <= 1'b0;
    end else if (load_start) begin
      mode_reg       <= MODE_LOAD;
      pos_reg        <= {`GB_BASIS_W{1'b0}};
      field_reg      <= FLD_Q;
      issued_all_reg <= 1'b0;
    end else if (req_fire) begin
      if (hdr_req) begin
        hdr_step_reg   <= hdr_step_reg + 4'd1;
        issued_all_reg <= hdr_last;
        if (hdr_step_reg != 4'd0) begin
          hdr_entry_reg <= hdr_entry_reg + 4'd1;
        end
      end else if (field_last) begin
        field_reg      <= FLD_Q;
        pos_reg        <= pos_reg + 1'b1;
        issued_all_reg <= (pos_reg == positions - 1'b1);
      end else begin
        field_reg <= field_reg + 3'd1;
      end
    end
  end

  // Track the reads in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= 2'b00;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[0], req_fire};
    end
    pipe_field_reg[0] <= field_reg;
    pipe_pos_reg[0]   <= pos_reg;
    pipe_last_reg[0]  <= hdr_req ? hdr_last : field_last;
    pipe_hdr_reg[0]   <= hdr_req;
    pipe_step_reg[0]  <= hdr_step_reg;
    pipe_step_reg[1]  <= pipe_step_reg[0];
    pipe_field_reg[1] <= pipe_field_reg[0];
    pipe_pos_reg[1]   <= pipe_pos_reg[0];
    pipe_last_reg[1]  <= pipe_last_reg[0];
    pipe_hdr_reg[1]   <= pipe_hdr_reg[0];
  end

  // Merge the response into the row
  always @(*) begin
    row_next = row_reg;
    case (pipe_field_reg[1])
      FLD_Q: row_next[35:0] = prd_rsp_data[35:0];
      FLD_MU: row_next[72:36] = prd_rsp_data[36:0];
      FLD_PSI: row_next[108:73] = prd_rsp_data[35:0];
      FLD_PSI_INV: row_next[144:109] = prd_rsp_data[35:0];
      FLD_SEED: row_next[508:253] = prd_rsp_data;
      FLD_PINV: row_next[180:145] = prd_rsp_data[35:0];
      FLD_PMOD: row_next[216:181] = prd_rsp_data[35:0];
      default: row_next[252:217] = prd_rsp_data[35:0];
    endcase
  end

  // Collect the responses
  always @(posedge clk) begin
    if (!rst_n) begin
      hdr_done_reg    <= 1'b0;
      written_reg <= {`GB_BASIS_W{1'b0}};
      ready_reg   <= 1'b0;
    end else begin
      hdr_done_reg <= 1'b0;
      if (hdr_start || load_start) begin
        written_reg <= {`GB_BASIS_W{1'b0}};
        ready_reg   <= 1'b0;
      end else if (rsp_last) begin
        written_reg <= written_reg + 1'b1;
        ready_reg   <= (written_reg == positions - 1'b1);
      end
      if (prd_rsp_valid && pipe_valid_reg[1] && pipe_hdr_reg[1]) begin
        hdr_done_reg <= pipe_last_reg[1];
      end
    end
  end

  // Hold the header, the key directory entry and the row under construction
  wire hdr_rsp = pipe_valid_reg[1] && pipe_hdr_reg[1];
  wire key_rsp = hdr_rsp && (pipe_step_reg[1] != 4'd0);
  wire [2:0] key_rsp_index = pipe_step_reg[1][2:0] - 3'd1;

  always @(posedge clk) begin
    if (hdr_rsp) begin
      if (pipe_step_reg[1] == 4'd1) begin
        keydir_data_reg <= prd_rsp_data;
      end else if (pipe_step_reg[1] == 4'd0) begin
        hdr_data_reg <= prd_rsp_data;
      end
    end
    if (pipe_valid_reg[1] && !pipe_hdr_reg[1]) begin
      row_reg <= (pipe_field_reg[1] == FLD_Q) ? {{(ROW_W - 36) {1'b0}}, prd_rsp_data[35:0]} :
                                                row_next;
    end
  end

  // Compare every further key set with the first in dnum and l_max
  always @(posedge clk) begin
    if (!rst_n || hdr_start) begin
      keys_differ_reg <= 1'b0;
    end else if (key_rsp && (pipe_step_reg[1] > 4'd1) &&
                 (prd_rsp_data[15:0] != keydir_data_reg[15:0])) begin
      keys_differ_reg <= 1'b1;
    end
  end

  assign keys_differ = keys_differ_reg;

  // Keep the key b base of every key set of the job
  gb_ram_1r1w #(
      .WIDTH (`GB_BBASE_PAGE_W),
      .DEPTH (`GB_ROT_MAX),
      .ADDR_W(3)
  ) u_keys (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(key_rd_index),
      .rd_data(key_rd_data),
      .wr_en  (key_rsp),
      .wr_addr(key_rsp_index),
      .wr_data(prd_rsp_data[`GB_IMGK_BBASE_PAGE])
  );

  // Keep the Galois elements apart, because the key inner product can be passes behind the
  // key b fetch
  gb_ram_1r1w #(
      .WIDTH (`GB_GALOIS_W),
      .DEPTH (`GB_ROT_MAX),
      .ADDR_W(3)
  ) u_galois (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(galois_rd_index),
      .rd_data(galois_rd_data),
      .wr_en  (key_rsp),
      .wr_addr(key_rsp_index),
      .wr_data(prd_rsp_data[`GB_IMGK_GALOIS_LOW])
  );

  // Grant one lookup per cycle
  wire [4:0] grant = lookup_req & ~(lookup_req - 5'd1);
  reg [`GB_BASIS_W-1:0] rd_pos;
  integer g;

  always @(*) begin
    rd_pos = {`GB_BASIS_W{1'b0}};
    for (g = 0; g < 5; g = g + 1) begin
      if (grant[g]) begin
        rd_pos = lookup_pos[g*`GB_BASIS_W+:`GB_BASIS_W];
      end
    end
  end

  assign lookup_grant = grant;
  assign const_ready = ready_reg;
  assign quiet = (pipe_valid_reg == 2'b00) && !load_req && !hdr_req;

  gb_ram_1r1w #(
      .WIDTH (ROW_W),
      .DEPTH (64),
      .ADDR_W(`GB_BASIS_W)
  ) u_table (
      .clk    (clk),
      .rd_en  (|lookup_req),
      .rd_addr(rd_pos),
      .rd_data(lookup_data),
      .wr_en  (rsp_last),
      .wr_addr(pipe_pos_reg[1]),
      .wr_data(row_next)
  );

endmodule
