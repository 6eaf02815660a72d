// Parameter image RAMs and constant read ports
`include "gb_defs.vh"

module gb_param_store #(
    parameter integer SLOTS = `GB_NUM_SLOTS
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Image writes from the loader
    input  wire                      wr_prime,
    input  wire                      wr_seed,
    input  wire                      wr_table,
    input  wire                      wr_keydir,
    input  wire [               2:0] wr_slot,
    input  wire                      wr_image,
    input  wire [               8:0] wr_addr,
    input  wire [             144:0] wr_prime_data,
    input  wire [             255:0] wr_seed_data,
    input  wire [             287:0] wr_table_data,
    input  wire [             511:0] wr_keydir_data,
    // Derived constants from the checker
    input  wire                      der_we,
    input  wire [               2:0] der_slot,
    input  wire                      der_image,
    input  wire [               6:0] der_addr,
    input  wire [    `GB_COEF_W-1:0] der_data,
    // Table reads of the checker, data in the next cycle
    input  wire                      chk_req_valid,
    output wire                      chk_req_ready,
    input  wire [               2:0] chk_req_slot,
    input  wire                      chk_req_image,
    input  wire [               8:0] chk_req_word,
    output wire [             287:0] chk_rsp_word,
    // Constant read port of the sequencer
    input  wire                      seq_prd_req_valid,
    output wire                      seq_prd_req_ready,
    input  wire [               2:0] seq_prd_req_slot,
    input  wire                      seq_prd_req_image,
    input  wire [`GB_PRD_KIND_W-1:0] seq_prd_req_kind,
    input  wire [   `GB_BASIS_W-1:0] seq_prd_req_index_a,
    input  wire [   `GB_BASIS_W-1:0] seq_prd_req_index_b,
    output reg                       seq_prd_rsp_valid,
    output reg  [`GB_PRD_DATA_W-1:0] seq_prd_rsp_data,
    // Constant read port of the basis converter
    input  wire                      bconv_prd_req_valid,
    output wire                      bconv_prd_req_ready,
    input  wire [               2:0] bconv_prd_req_slot,
    input  wire                      bconv_prd_req_image,
    input  wire [`GB_PRD_KIND_W-1:0] bconv_prd_req_kind,
    input  wire [   `GB_BASIS_W-1:0] bconv_prd_req_index_a,
    input  wire [   `GB_BASIS_W-1:0] bconv_prd_req_index_b,
    output reg                       bconv_prd_rsp_valid,
    output reg  [`GB_PRD_DATA_W-1:0] bconv_prd_rsp_data
);

  localparam integer CoefW = `GB_COEF_W;
  localparam integer DataW = `GB_PRD_DATA_W;

  // RAM kinds
  localparam [2:0] RamPrime = 3'd0;
  localparam [2:0] RamSeed = 3'd1;
  localparam [2:0] RamTable = 3'd2;
  localparam [2:0] RamKeydir = 3'd3;
  localparam [2:0] RamDerived = 3'd4;
  localparam [2:0] RamNone = 3'd7;

  // Requesters
  localparam integer Requesters = 3;
  localparam integer ReqSeq = 0;
  localparam integer ReqBconv = 1;
  localparam integer ReqCheck = 2;

  // Seed RAM word of the header
  localparam [5:0] HeaderIndex = 6'd63;

  // Map a constant request to a RAM and an address
  function automatic [2:0] ram_of(input [`GB_PRD_KIND_W-1:0] kind);
    begin
      case (kind)
        `GB_PRD_Q, `GB_PRD_MU, `GB_PRD_PSI, `GB_PRD_PSI_INV: ram_of = RamPrime;
        `GB_PRD_SEED, `GB_PRD_HEADER: ram_of = RamSeed;
        `GB_PRD_TABLE: ram_of = RamTable;
        `GB_PRD_KEYDIR: ram_of = RamKeydir;
        `GB_PRD_PINV, `GB_PRD_PMOD: ram_of = RamDerived;
        default: ram_of = RamNone;
      endcase
    end
  endfunction

  // Table entry index k*60 + t, by shifts
  function automatic [11:0] table_entry(input [5:0] k, input [5:0] t);
    begin
      table_entry = {k, 6'd0} - {4'd0, k, 2'd0} + {6'd0, t};
    end
  endfunction

  // The low bits of a table entry pick the lane after the read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [8:0] addr_of(input [`GB_PRD_KIND_W-1:0] kind, input [5:0] index_a,
                                   input [5:0] index_b);
    reg [11:0] entry;
    begin
      entry = table_entry(index_a, index_b);
      case (kind)
        `GB_PRD_HEADER: addr_of = {3'd0, HeaderIndex};
        `GB_PRD_TABLE: addr_of = entry[11:3];
        `GB_PRD_KEYDIR: addr_of = {4'd0, index_a[5:1]};
        `GB_PRD_PMOD: addr_of = {2'd0, 1'b1, index_a};
        default: addr_of = {3'd0, index_a};
      endcase
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Select the answer from a RAM word
  function automatic [DataW-1:0] answer(input [`GB_PRD_KIND_W-1:0] kind, input [2:0] lane,
                                        input half, input [144:0] prime, input [255:0] seed,
                                        input [287:0] table_word, input [511:0] keydir,
                                        input [CoefW-1:0] derived);
    begin
      answer = {DataW{1'b0}};
      case (kind)
        `GB_PRD_Q: answer[CoefW-1:0] = prime[35:0];
        `GB_PRD_MU: answer[`GB_MU_W-1:0] = prime[72:36];
        `GB_PRD_PSI: answer[CoefW-1:0] = prime[108:73];
        `GB_PRD_PSI_INV: answer[CoefW-1:0] = prime[144:109];
        `GB_PRD_SEED: answer = seed;
        `GB_PRD_HEADER: answer[63:0] = seed[63:0];
        `GB_PRD_TABLE: answer[CoefW-1:0] = table_word[lane*CoefW+:CoefW];
        `GB_PRD_KEYDIR: answer = half ? keydir[511:256] : keydir[255:0];
        `GB_PRD_PINV, `GB_PRD_PMOD: answer[CoefW-1:0] = derived;
        default: answer = {DataW{1'b0}};
      endcase
    end
  endfunction

  // Requests as slot, RAM and address
  wire [Requesters-1:0] req_valid = {chk_req_valid, bconv_prd_req_valid, seq_prd_req_valid};
  wire [Requesters*3-1:0] req_slot = {chk_req_slot, bconv_prd_req_slot, seq_prd_req_slot};
  wire [Requesters-1:0] req_image = {chk_req_image, bconv_prd_req_image, seq_prd_req_image};
  wire [Requesters*3-1:0] req_ram = {
    RamTable, ram_of(bconv_prd_req_kind), ram_of(seq_prd_req_kind)
  };
  wire [Requesters*9-1:0] req_addr = {
    chk_req_word,
    addr_of(bconv_prd_req_kind, bconv_prd_req_index_a, bconv_prd_req_index_b),
    addr_of(seq_prd_req_kind, seq_prd_req_index_a, seq_prd_req_index_b)
  };

  // Rotate priority every cycle so that no requester waits more than two cycles
  reg [1:0] prio_reg;
  always @(posedge clk) begin
    if (!rst_n) prio_reg <= 2'd0;
    else prio_reg <= (prio_reg == 2'd2) ? 2'd0 : prio_reg + 1'b1;
  end

  function automatic [1:0] rank(input [1:0] requester, input [1:0] first);
    begin
      rank = (requester >= first) ? requester - first : requester + 2'd3 - first;
    end
  endfunction

  reg [Requesters-1:0] grant;
  integer gi, gj;
  always @(*) begin
    for (gi = 0; gi < Requesters; gi = gi + 1) begin
      grant[gi] = rst_n && req_valid[gi];
      for (gj = 0; gj < Requesters; gj = gj + 1) begin
        if ((gj != gi) && req_valid[gj] && (req_slot[gj*3+:3] == req_slot[gi*3+:3])
            && (req_ram[gj*3+:3] == req_ram[gi*3+:3]) && (req_ram[gi*3+:3] != RamNone)
            && (rank(
                gj[1:0], prio_reg
            ) < rank(
                gi[1:0], prio_reg
            ))) begin
          grant[gi] = 1'b0;
        end
      end
    end
  end

  assign seq_prd_req_ready = grant[ReqSeq];
  assign bconv_prd_req_ready = grant[ReqBconv];
  assign chk_req_ready = grant[ReqCheck];

  // Drive each RAM read port from its granted requester
  reg [SLOTS*5-1:0] rd_en;
  reg [SLOTS*5*10-1:0] rd_addr;
  integer si, ri, qi;
  always @(*) begin
    rd_en   = {SLOTS * 5{1'b0}};
    rd_addr = {SLOTS * 50{1'b0}};
    for (si = 0; si < SLOTS; si = si + 1) begin
      for (ri = 0; ri < 5; ri = ri + 1) begin
        for (qi = 0; qi < Requesters; qi = qi + 1) begin
          if (grant[qi] && (req_slot[qi*3+:3] == si[2:0]) && (req_ram[qi*3+:3] == ri[2:0])) begin
            rd_en[si*5+ri] = 1'b1;
            rd_addr[(si*5+ri)*10+:10] = {req_image[qi], req_addr[qi*9+:9]};
          end
        end
      end
    end
  end

  // RAMs, both images of a slot in one instance
  wire [  SLOTS*145-1:0] prime_q;
  wire [  SLOTS*256-1:0] seed_q;
  wire [  SLOTS*288-1:0] table_q;
  wire [  SLOTS*512-1:0] keydir_q;
  wire [SLOTS*CoefW-1:0] derived_q;

  genvar gs;
  generate
    for (gs = 0; gs < SLOTS; gs = gs + 1) begin : g_slot
      gb_ram_1r1w #(
          .WIDTH (145),
          .DEPTH (128),
          .ADDR_W(7)
      ) u_prime (
          .clk(clk),
          .rd_en(rd_en[gs*5+RamPrime]),
          .rd_addr({rd_addr[(gs*5+RamPrime)*10+9], rd_addr[(gs*5+RamPrime)*10+:6]}),
          .rd_data(prime_q[gs*145+:145]),
          .wr_en(wr_prime && (wr_slot == gs)),
          .wr_addr({wr_image, wr_addr[5:0]}),
          .wr_data(wr_prime_data)
      );

      gb_ram_1r1w #(
          .WIDTH (256),
          .DEPTH (128),
          .ADDR_W(7)
      ) u_seed (
          .clk(clk),
          .rd_en(rd_en[gs*5+RamSeed]),
          .rd_addr({rd_addr[(gs*5+RamSeed)*10+9], rd_addr[(gs*5+RamSeed)*10+:6]}),
          .rd_data(seed_q[gs*256+:256]),
          .wr_en(wr_seed && (wr_slot == gs)),
          .wr_addr({wr_image, wr_addr[5:0]}),
          .wr_data(wr_seed_data)
      );

      gb_ram_1r1w #(
          .WIDTH (288),
          .DEPTH (1024),
          .ADDR_W(10)
      ) u_table (
          .clk(clk),
          .rd_en(rd_en[gs*5+RamTable]),
          .rd_addr(rd_addr[(gs*5+RamTable)*10+:10]),
          .rd_data(table_q[gs*288+:288]),
          .wr_en(wr_table && (wr_slot == gs)),
          .wr_addr({wr_image, wr_addr}),
          .wr_data(wr_table_data)
      );

      gb_ram_1r1w #(
          .WIDTH (512),
          .DEPTH (16),
          .ADDR_W(4)
      ) u_keydir (
          .clk(clk),
          .rd_en(rd_en[gs*5+RamKeydir]),
          .rd_addr({rd_addr[(gs*5+RamKeydir)*10+9], rd_addr[(gs*5+RamKeydir)*10+:3]}),
          .rd_data(keydir_q[gs*512+:512]),
          .wr_en(wr_keydir && (wr_slot == gs)),
          .wr_addr({wr_image, wr_addr[2:0]}),
          .wr_data(wr_keydir_data)
      );

      gb_ram_1r1w #(
          .WIDTH (CoefW),
          .DEPTH (256),
          .ADDR_W(8)
      ) u_derived (
          .clk(clk),
          .rd_en(rd_en[gs*5+RamDerived]),
          .rd_addr({rd_addr[(gs*5+RamDerived)*10+9], rd_addr[(gs*5+RamDerived)*10+:7]}),
          .rd_data(derived_q[gs*CoefW+:CoefW]),
          .wr_en(der_we && (der_slot == gs)),
          .wr_addr({der_image, der_addr}),
          .wr_data(der_data)
      );
    end
  endgenerate

  // Checker table word, straight from the RAM
  reg [2:0] chk_slot_reg;
  always @(posedge clk) begin
    if (chk_req_valid && chk_req_ready) chk_slot_reg <= chk_req_slot;
  end
  assign chk_rsp_word = table_q[chk_slot_reg*288+:288];

  // Register the answer in the cycle after the RAM read
  reg                       seq_stage_reg;
  reg  [               2:0] seq_slot_reg;
  reg  [`GB_PRD_KIND_W-1:0] seq_kind_reg;
  reg  [               2:0] seq_lane_reg;
  reg                       seq_half_reg;
  reg                       bconv_stage_reg;
  reg  [               2:0] bconv_slot_reg;
  reg  [`GB_PRD_KIND_W-1:0] bconv_kind_reg;
  reg  [               2:0] bconv_lane_reg;
  reg                       bconv_half_reg;

  // Only the lane bits of the entry index are kept here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              11:0] seq_entry = table_entry(seq_prd_req_index_a, seq_prd_req_index_b);
  wire [              11:0] bconv_entry = table_entry(bconv_prd_req_index_a, bconv_prd_req_index_b);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_stage_reg <= 1'b0;
      bconv_stage_reg <= 1'b0;
      seq_prd_rsp_valid <= 1'b0;
      bconv_prd_rsp_valid <= 1'b0;
    end else begin
      seq_stage_reg <= seq_prd_req_valid && seq_prd_req_ready;
      bconv_stage_reg <= bconv_prd_req_valid && bconv_prd_req_ready;
      seq_prd_rsp_valid <= seq_stage_reg;
      bconv_prd_rsp_valid <= bconv_stage_reg;
    end
  end

  always @(posedge clk) begin
    seq_slot_reg <= seq_prd_req_slot;
    seq_kind_reg <= seq_prd_req_kind;
    seq_lane_reg <= seq_entry[2:0];
    seq_half_reg <= seq_prd_req_index_a[0];
    bconv_slot_reg <= bconv_prd_req_slot;
    bconv_kind_reg <= bconv_prd_req_kind;
    bconv_lane_reg <= bconv_entry[2:0];
    bconv_half_reg <= bconv_prd_req_index_a[0];
    seq_prd_rsp_data <= answer(
        seq_kind_reg,
        seq_lane_reg,
        seq_half_reg,
        prime_q[seq_slot_reg*145+:145],
        seed_q[seq_slot_reg*256+:256],
        table_q[seq_slot_reg*288+:288],
        keydir_q[seq_slot_reg*512+:512],
        derived_q[seq_slot_reg*CoefW+:CoefW]
    );
    bconv_prd_rsp_data <= answer(
        bconv_kind_reg,
        bconv_lane_reg,
        bconv_half_reg,
        prime_q[bconv_slot_reg*145+:145],
        seed_q[bconv_slot_reg*256+:256],
        table_q[bconv_slot_reg*288+:288],
        keydir_q[bconv_slot_reg*512+:512],
        derived_q[bconv_slot_reg*CoefW+:CoefW]
    );
  end

endmodule
