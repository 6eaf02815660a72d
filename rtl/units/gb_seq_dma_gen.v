// Sequencer DMA command generator
`include "gb_defs.vh"

module gb_seq_dma_gen #(
    parameter [0:0] CTX = 1'b0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire                      key_start,
    input  wire                      back_start,
    input  wire                      stop_key,
    input  wire                      stop_back,
    input  wire                      tail_start,
    input  wire                      stop_tail,
    input  wire [    `GB_LOGN_W-1:0] logn,
    input  wire [               3:0] shift,
    input  wire [    `GB_SLOT_W-1:0] base,
    input  wire [   `GB_BASIS_W-1:0] limbs,
    input  wire [   `GB_BASIS_W-1:0] level,
    input  wire [   `GB_BASIS_W-1:0] nq,
    input  wire [               3:0] specials,
    input  wire [   `GB_BASIS_W-1:0] alpha,
    input  wire [               2:0] digits,
    input  wire [   `GB_BASIS_W-1:0] alpha_last,
    input  wire                      fused,
    input  wire                      add_c1,
    input  wire [   `GB_BASIS_W-1:0] out_limbs,
    input  wire [               2:0] ring_mask,
    input  wire [               3:0] ring_depth,
    input  wire [               4:0] kb_mask,
    input  wire [               5:0] kb_depth,
    input  wire [               8:0] off_acc0,
    input  wire [               8:0] off_acc1,
    input  wire [               8:0] off_kb,
    input  wire [               8:0] off_c,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_input,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_c0,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_c1,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_dest,
    input  wire [`GB_AXI_ADDR_W-1:0] addr_bbase,
    input  wire [               9:0] kmac_all,
    input  wire [               3:0] open_ct,
    input  wire [               3:0] open_key0,
    input  wire [               3:0] open_key1,
    input  wire [               9:0] c_use_done,
    input  wire                      resident,
    input  wire [               9:0] comb_done,
    input  wire [               2:0] wr_open,
    input  wire                      write_ok,
    output wire                      wr_all,
    output wire                      key_done,
    output wire                      cmd_valid,
    output wire [     `GB_DMC_W-1:0] cmd_data,
    input  wire                      cmd_issue
);

  // Keep at most half a read engine's queue of this context open on each read port. A
  // read that gb_dma's engine cannot take waits in its single command register, where it
  // holds back the reads and writes of the other ports, so the two contexts together must
  // not exceed the queue. Two open limbs still keep a port busy at 500 cycles of latency.
  localparam integer READS_OPEN = `GB_SEQ_RD_OPEN;
  localparam [3:0] OPEN_MAX = READS_OPEN[3:0];

  localparam [3:0] KIND_IN = 4'd0;
  localparam [3:0] KIND_KB = 4'd1;
  localparam [3:0] KIND_C = 4'd2;
  localparam [3:0] KIND_WR = 4'd3;

  // Map a limb offset of the region to a line slot
  function [`GB_SLOT_W-1:0] slot_of;
    input [8:0] off;
    input [3:0] sh;
    input [`GB_SLOT_W-1:0] region;
    reg [`GB_SLOT_W-1:0] lines;
    begin
      lines   = {{(`GB_SLOT_W - 9) {1'b0}}, off} << sh;
      slot_of = region + lines;
    end
  endfunction

  // Byte offset of limb index in memory, index * 4.5N
  function [`GB_AXI_ADDR_W-1:0] limb_bytes;
    input [9:0] index;
    input [`GB_LOGN_W-1:0] log_n;
    reg [13:0] nines;
    begin
      nines = {index, 3'b000} + {4'd0, index};
      limb_bytes = {{(`GB_AXI_ADDR_W - 14) {1'b0}}, nines} << (log_n - 5'd1);
    end
  endfunction

  reg [`GB_BASIS_W-1:0] in_reg;
  reg in_done_reg;
  reg [9:0] kb_reg;
  reg [9:0] row_reg;
  reg [9:0] kb_index_reg;
  reg [`GB_AXI_ADDR_W-1:0] kb_bytes_reg;
  reg [1:0] kb_prep_reg;
  reg [`GB_BASIS_W-1:0] c_index_reg;
  reg c_pass_reg;
  reg c_done_reg;
  reg [9:0] c_reg;
  reg [6:0] wr_reg;
  reg wr_done_reg;

  reg have_reg;
  reg held_reg;
  reg [1:0] part_reg;
  reg [`GB_DMC_W-1:0] cmd_reg;

  wire [`GB_BASIS_W-1:0] walk_pos;
  // Walker outputs this generator does not need
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] walk_digit;
  wire walk_own;
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_end;
  wire walk_done;

  wire [4:0] kb_slot = kb_reg[4:0] & kb_mask;
  wire [9:0] kb_ahead = kb_reg - kmac_all;
  // A resident c0 holds every limb at its index in fetch order
  wire [`GB_BASIS_W-1:0] c_slot = resident ? c_index_reg : {3'd0, c_reg[2:0] & ring_mask};
  wire [`GB_BASIS_W-1:0] kb_basis = (walk_pos < limbs) ? walk_pos : (nq + (walk_pos - limbs));
  wire [  `GB_BASIS_W-1:0] c_limb = !fused ? c_index_reg :
                                    (c_index_reg == 6'd0) ? level : (c_index_reg - 6'd1);
  wire c_last = (c_index_reg == limbs - 1'b1);
  wire [6:0] wr_total = {out_limbs, 1'b0};
  wire wr_acc1 = (wr_reg >= {1'b0, out_limbs});
  wire [`GB_BASIS_W-1:0] wr_limb = wr_acc1 ? (wr_reg[5:0] - out_limbs) : wr_reg[5:0];

  wire ct_room = (open_ct < OPEN_MAX);
  wire want_in = !in_done_reg && ct_room;
  // The key b ring runs in key order across passes, so its count is the job's
  wire kb_port_room = kb_reg[0] ? (open_key1 < OPEN_MAX) : (open_key0 < OPEN_MAX);
  wire want_kb = !walk_done && kb_prep_reg[1] && (kb_ahead < {4'd0, kb_depth}) && kb_port_room;
  wire c_room = resident || ((c_use_done + {6'd0, ring_depth}) > c_reg);
  wire want_c = !c_done_reg && c_room && ct_room;
  // Write each output limb once its own COMBINE has completed
  // Keep at most two writes outstanding, which is enough to fill the write channel, so that
  // the write-back never takes the DMA command queue from the key b fetch of a pass ahead.
  // The two may belong to the pass before, which completes behind the tail.
  wire want_wr = !wr_done_reg && write_ok && (comb_done > {3'd0, wr_reg}) && (wr_open < 3'd2);
  localparam [1:0] PART_KEY = 2'd0;
  localparam [1:0] PART_BACK = 2'd1;
  localparam [1:0] PART_TAIL = 2'd2;

  wire go_in = !stop_back && want_in;
  wire go_key = !stop_key && want_kb;
  wire go_c = !stop_back && want_c;
  wire go_wr = !stop_tail && want_wr;
  // Take the input first, then the write-back, whose two outstanding writes must never wait
  // behind the key b fetch of a pass ahead
  wire build = !have_reg && (go_in || go_key || go_c || go_wr);
  wire wr_step = build && !go_in && go_wr;
  wire kb_step = build && !go_in && !go_wr && go_key;
  wire c_step = build && !go_in && !go_wr && !go_key;
  wire next = start || key_start;
  wire tail_next = start || tail_start;

  gb_seq_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (next),
      .step      (kb_step),
      .with_own  (1'b1),
      .limbs     (limbs),
      .specials  (specials),
      .alpha     (alpha),
      .digits    (digits),
      .alpha_last(alpha_last),
      .pos       (walk_pos),
      .digit     (walk_digit),
      .own       (walk_own),
      .digit_end (walk_end),
      .done      (walk_done)
  );

  // Form the key limb offset over two registered steps after each walker step
  // The walker's basis mapping, the row add and the limb size multiply do not fit
  // in the cycle that also adds the key set base, so a key fetch waits two cycles
  // after the previous one. A limb transfer takes far longer than that.
  always @(posedge clk) begin
    if (!rst_n || next || kb_step) begin
      kb_prep_reg <= 2'b00;
    end else begin
      kb_prep_reg <= {kb_prep_reg[0], 1'b1};
    end
    kb_index_reg <= row_reg + {4'd0, kb_basis};
    kb_bytes_reg <= limb_bytes(kb_index_reg, logn);
  end

  // Fetch the input once per job
  always @(posedge clk) begin
    if (!rst_n || start) begin
      in_reg      <= {`GB_BASIS_W{1'b0}};
      in_done_reg <= 1'b0;
    end else if (build && go_in) begin
      in_reg      <= in_reg + 1'b1;
      in_done_reg <= (in_reg == limbs - 1'b1);
    end
  end

  // Count key b limbs across the passes of the job
  always @(posedge clk) begin
    if (!rst_n || start) begin
      kb_reg <= 10'd0;
    end else if (kb_step) begin
      kb_reg <= kb_reg + 10'd1;
    end
  end

  // Restart the key row with each key b pass and the c and write streams with each back
  always @(posedge clk) begin
    if (!rst_n || next) begin
      row_reg <= 10'd0;
    end else if (kb_step && walk_end) begin
      row_reg <= row_reg + {4'd0, nq} + {6'd0, specials};
    end
  end

  // Fetch a resident c0 in the job's first pass only
  always @(posedge clk) begin
    if (!rst_n || start) begin
      c_index_reg <= {`GB_BASIS_W{1'b0}};
      c_pass_reg  <= 1'b0;
      c_done_reg  <= 1'b0;
      c_reg       <= 10'd0;
    end else if (back_start) begin
      c_index_reg <= {`GB_BASIS_W{1'b0}};
      c_pass_reg  <= 1'b0;
      c_done_reg  <= resident;
      c_reg       <= 10'd0;
    end else if (c_step) begin
      c_reg <= c_reg + 10'd1;
      c_index_reg <= c_last ? {`GB_BASIS_W{1'b0}} : c_index_reg + 1'b1;
      if (c_last) begin
        c_pass_reg <= 1'b1;
        c_done_reg <= c_pass_reg || !add_c1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || tail_next) begin
      wr_reg      <= 7'd0;
      wr_done_reg <= 1'b0;
    end else if (wr_step) begin
      wr_reg      <= wr_reg + 7'd1;
      wr_done_reg <= (wr_reg == wr_total - 7'd1);
    end
  end

  // Pick the next transfer and build it
  always @(posedge clk) begin
    if (!rst_n || start) begin
      have_reg <= 1'b0;
      held_reg <= 1'b0;
      part_reg <= PART_BACK;
    end else begin
      held_reg <= cmd_valid && !cmd_issue;
      if (cmd_issue) begin
        have_reg <= 1'b0;
      end
      if (build) begin
        have_reg              <= 1'b1;
        part_reg              <= kb_step ? PART_KEY : wr_step ? PART_TAIL : PART_BACK;
        cmd_reg               <= {`GB_DMC_W{1'b0}};
        cmd_reg[`GB_DMC_LOGN] <= logn;
        cmd_reg[`GB_DMC_OP]   <= `GB_DMOP_READ;
        cmd_reg[`GB_DMC_PORT] <= `GB_PORT_CT;
        if (go_in) begin
          cmd_reg[`GB_DMC_TAG]  <= {CTX, KIND_IN, 1'b0, in_reg};
          cmd_reg[`GB_DMC_SLOT] <= slot_of({3'd0, in_reg}, shift, base);
          cmd_reg[`GB_DMC_ADDR] <= addr_input + limb_bytes({4'd0, in_reg}, logn);
        end else if (wr_step) begin
          cmd_reg[`GB_DMC_TAG] <= {CTX, KIND_WR, wr_reg};
          cmd_reg[`GB_DMC_OP] <= `GB_DMOP_WRITE;
          cmd_reg[`GB_DMC_SLOT] <= slot_of(
              (wr_acc1 ? off_acc1 : off_acc0) + {3'd0, wr_limb}, shift, base
          );
          cmd_reg[`GB_DMC_ADDR] <= addr_dest + limb_bytes({3'd0, wr_reg}, logn);
        end else if (kb_step) begin
          cmd_reg[`GB_DMC_TAG]  <= {CTX, KIND_KB, kb_reg[0], 1'b0, kb_slot};
          cmd_reg[`GB_DMC_PORT] <= kb_reg[0] ? `GB_PORT_KEY1 : `GB_PORT_KEY0;
          cmd_reg[`GB_DMC_SLOT] <= slot_of(off_kb + {4'd0, kb_slot}, shift, base);
          cmd_reg[`GB_DMC_ADDR] <= addr_bbase + kb_bytes_reg;
        end else begin
          cmd_reg[`GB_DMC_TAG] <= {CTX, KIND_C, 1'b0, c_slot};
          cmd_reg[`GB_DMC_SLOT] <= slot_of(off_c + {3'd0, c_slot}, shift, base);
          cmd_reg[`GB_DMC_ADDR] <= (c_pass_reg ? addr_c1 : addr_c0) + limb_bytes(
              {4'd0, c_limb}, logn
          );
        end
      end
    end
  end

  wire stop_part = (part_reg == PART_KEY) ? stop_key :
                   (part_reg == PART_TAIL) ? stop_tail : stop_back;

  // The key b pass is handed over once its last fetch has left
  assign key_done = walk_done && !(have_reg && (part_reg == PART_KEY));

  assign cmd_valid = have_reg && (held_reg || !stop_part);
  assign wr_all = wr_done_reg;
  assign cmd_data = cmd_reg;

endmodule
