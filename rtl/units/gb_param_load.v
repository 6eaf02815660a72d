// Parameter image reader with CRC and field checks
`include "gb_defs.vh"

module gb_param_load #(
    parameter integer FLAGS = 10
) (
    input  wire             clk,
    input  wire             rst_n,
    // Start one load
    input  wire             start_valid,
    input  wire [      2:0] start_slot,
    input  wire             start_image,
    input  wire [    63:12] start_addr,
    output wire             idle,
    input  wire             cancel,
    // Image client of the DMA
    output wire             img_req_valid,
    input  wire             img_req_ready,
    output wire [     63:0] img_req_addr,
    input  wire             img_beat_valid,
    input  wire [    511:0] img_beat_data,
    input  wire             img_beat_last,
    input  wire [      1:0] img_beat_resp,
    input  wire             img_busy,
    // Image writes
    output reg              wr_prime,
    output reg              wr_seed,
    output reg              wr_table,
    output reg              wr_keydir,
    output wire [      2:0] wr_slot,
    output wire             wr_image,
    output reg  [      8:0] wr_addr,
    output reg  [    144:0] wr_prime_data,
    output reg  [    255:0] wr_seed_data,
    output reg  [    287:0] wr_table_data,
    output reg  [    511:0] wr_keydir_data,
    // Header and field results
    output reg  [      4:0] logn,
    output reg  [      5:0] nq,
    output reg  [      3:0] np,
    output reg  [     63:0] arith_ok,
    output reg  [     63:0] psi_ok,
    output reg  [     63:0] psi_inv_ok,
    output reg  [FLAGS-1:0] field_bad,
    // Finish
    output reg              done_valid,
    output reg              done_read_error,
    output reg  [      1:0] done_resp,
    output reg              done_crc_ok
);

  localparam integer Beats = `GB_IMG_BEATS;
  localparam [9:0] LastBeat = Beats[9:0] - 10'd1;
  localparam [9:0] TableBeat0 = `GB_IMG_TABLE_BEAT0;
  localparam [9:0] KeydirBeat0 = `GB_IMG_KEYDIR_BEAT0;
  localparam [5:0] BasisMax = `GB_BASIS_MAX;
  localparam integer CoefW = `GB_COEF_W;

  // Field flags, one per legality code
  localparam integer FlagMagic = 0;
  localparam integer FlagLogn = 1;
  localparam integer FlagCounts = 2;
  localparam integer FlagQRange = 3;
  localparam integer FlagQMod = 4;
  localparam integer FlagBarrett = 5;
  localparam integer FlagPsi = 6;
  localparam integer FlagPsiInv = 7;
  localparam integer FlagTable = 8;
  localparam integer FlagKeydir = 9;

  // Load states
  localparam [1:0] StIdle = 2'd0;
  localparam [1:0] StRequest = 2'd1;
  localparam [1:0] StReceive = 2'd2;

  reg [  1:0] state_reg;
  reg [  2:0] slot_reg;
  reg         image_reg;
  reg [63:12] addr_reg;
  reg [  9:0] count_reg;
  reg         drop_reg;

  // Registered beat
  reg         beat_valid_reg;
  reg [  9:0] beat_index_reg;
  reg [511:0] beat_data_reg;
  reg [  1:0] beat_resp_reg;

  reg [ 31:0] crc_reg;
  reg         read_error_reg;
  reg [  1:0] resp_reg;
  reg [  5:0] row_reg;
  reg [  5:0] col_reg;

  assign img_req_valid = rst_n && (state_reg == StRequest);
  assign img_req_addr = {addr_reg, 12'd0};
  assign idle = (state_reg == StIdle) && !beat_valid_reg;
  assign wr_slot = slot_reg;
  assign wr_image = image_reg;

  // The beat count ends the image, so the last flag is redundant.
  /* verilator lint_off UNUSEDSIGNAL */
  wire last_unused = img_beat_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Track the request and count beats
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= StIdle;
      slot_reg <= 3'd0;
      image_reg <= 1'b0;
      addr_reg <= 52'd0;
      count_reg <= 10'd0;
      drop_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      beat_index_reg <= 10'd0;
      beat_resp_reg <= 2'd0;
    end else begin
      beat_valid_reg <= 1'b0;
      if (cancel) drop_reg <= 1'b1;
      case (state_reg)
        StIdle: begin
          if (start_valid) begin
            state_reg <= StRequest;
            slot_reg  <= start_slot;
            image_reg <= start_image;
            addr_reg  <= start_addr;
            count_reg <= 10'd0;
            drop_reg  <= 1'b0;
          end
        end
        StRequest: begin
          // The image client drops a request taken in the cycle of a cancel.
          if (cancel) state_reg <= StIdle;
          else if (img_req_ready) state_reg <= StReceive;
        end
        default: begin
          if (img_beat_valid) begin
            beat_valid_reg <= !(cancel || drop_reg);
            beat_index_reg <= count_reg;
            beat_resp_reg <= img_beat_resp;
            count_reg <= count_reg + 1'b1;
          end
          // End a cancelled read when the image client has stopped it
          if (cancel || drop_reg) begin
            if (!img_busy) state_reg <= StIdle;
          end else if (img_beat_valid && (count_reg == LastBeat)) begin
            state_reg <= StIdle;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (img_beat_valid) beat_data_reg <= img_beat_data;
  end

  // Decode the registered beat
  wire [ 9:0] b = beat_index_reg;
  wire        is_header = beat_valid_reg && (b == 10'd0);
  wire        is_prime = beat_valid_reg && (b >= 10'd1) && (b < TableBeat0);
  wire        is_table = beat_valid_reg && (b >= TableBeat0) && (b < KeydirBeat0);
  wire        is_keydir = beat_valid_reg && (b >= KeydirBeat0) && (b < LastBeat);
  wire        is_trailer = beat_valid_reg && (b == LastBeat);
  wire [ 5:0] prime_index = b[5:0] - 6'd1;
  wire [ 8:0] table_word = b[8:0] - TableBeat0[8:0];
  wire [ 2:0] keydir_word = b[2:0] - KeydirBeat0[2:0];
  wire [ 6:0] basis = {1'b0, nq} + {3'd0, np};

  // CRC over every byte before the trailer field
  wire [31:0] crc_full;
  wire [31:0] crc_trailer;
  gb_crc32 #(
      .BYTES(64)
  ) u_crc_full (
      .crc_in (crc_reg),
      .data   (beat_data_reg),
      .crc_out(crc_full)
  );
  gb_crc32 #(
      .BYTES(60)
  ) u_crc_trailer (
      .crc_in (crc_reg),
      .data   (beat_data_reg[479:0]),
      .crc_out(crc_trailer)
  );

  // Header fields
  wire    [63:0] header = beat_data_reg[63:0];
  wire    [ 7:0] head_logn = header[`GB_IMGH_LOGN];
  wire    [ 7:0] head_nq = header[`GB_IMGH_NQ];
  wire    [ 7:0] head_np = header[`GB_IMGH_NP];

  // Prime record fields
  wire    [63:0] q_field = beat_data_reg[`GB_IMGP_Q];
  wire    [63:0] mu_field = beat_data_reg[`GB_IMGP_MU];
  wire    [63:0] psi_field = beat_data_reg[`GB_IMGP_PSI];
  wire    [63:0] psi_inv_field = beat_data_reg[`GB_IMGP_PSI_INV];
  wire    [63:0] q_mod_mask = ~(64'hFFFF_FFFF_FFFF_FFFF << ({1'b0, logn} + 6'd1));
  wire           used_prime = ({1'b0, prime_index} < basis);
  wire           q_in_range = (q_field[63:36] == 28'd0) && q_field[35] && (q_field[34:0] != 35'd0);
  wire           q_mod_ok = ((q_field & q_mod_mask) == 64'd1);
  wire           mu_narrow = (mu_field[63:`GB_MU_W] == 27'd0);
  wire           psi_below = (psi_field < q_field);
  wire           psi_inv_below = (psi_inv_field < q_field);

  // Table lanes, tracked as row and column without division
  reg     [ 7:0] lane_bad;
  reg     [ 6:0] lane_col;
  reg     [ 5:0] lane_row;
  integer        li;
  always @(*) begin
    lane_bad = 8'd0;
    for (li = 0; li < 8; li = li + 1) begin
      lane_col = {1'b0, col_reg} + li[6:0];
      lane_row = row_reg;
      if (lane_col >= {1'b0, BasisMax}) begin
        lane_col = lane_col - {1'b0, BasisMax};
        lane_row = row_reg + 1'b1;
      end
      if (({1'b0, lane_row} < basis) && (lane_col < basis) && (lane_col[5:0] != lane_row) &&
          (beat_data_reg[li*64+CoefW+:64-CoefW] != 28'd0)) begin
        lane_bad[li] = 1'b1;
      end
    end
  end
  wire [6:0] next_col = {1'b0, col_reg} + 7'd8;

  // Key directory entries, two per beat
  reg [1:0] entry_bad;
  // Reserved bits 31:16 of an entry are not checked.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] entry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] alpha_room;
  integer ei;
  always @(*) begin
    entry_bad = 2'd0;
    entry = 64'd0;
    alpha_room = 16'd0;
    for (ei = 0; ei < 2; ei = ei + 1) begin
      entry = beat_data_reg[ei*256+:64];
      alpha_room = {4'd0, np} * entry[`GB_IMGK_DNUM];
      if ((entry[`GB_IMGK_DNUM] != 8'd0) &&
          ((entry[`GB_IMGK_DNUM] > `GB_DNUM_MAX) || (entry[`GB_IMGK_LMAX] >= {2'd0, nq}) ||
           ({8'd0, entry[`GB_IMGK_LMAX]} >= alpha_room) || !entry[32] ||
           ((entry[`GB_IMGK_GALOIS] >> ({1'b0, logn} + 6'd1)) != 32'd0))) begin
        entry_bad[ei] = 1'b1;
      end
    end
  end

  // Collect flags and write the image
  always @(posedge clk) begin
    if (!rst_n) begin
      crc_reg <= 32'hFFFF_FFFF;
      read_error_reg <= 1'b0;
      resp_reg <= 2'd0;
      row_reg <= 6'd0;
      col_reg <= 6'd0;
      logn <= 5'd0;
      nq <= 6'd0;
      np <= 4'd0;
      arith_ok <= 64'd0;
      psi_ok <= 64'd0;
      psi_inv_ok <= 64'd0;
      field_bad <= {FLAGS{1'b0}};
      done_valid <= 1'b0;
      done_read_error <= 1'b0;
      done_resp <= 2'd0;
      done_crc_ok <= 1'b0;
    end else begin
      done_valid <= 1'b0;
      if (start_valid && (state_reg == StIdle)) begin
        crc_reg <= 32'hFFFF_FFFF;
        read_error_reg <= 1'b0;
        resp_reg <= 2'd0;
        row_reg <= 6'd0;
        col_reg <= 6'd0;
        arith_ok <= 64'd0;
        psi_ok <= 64'd0;
        psi_inv_ok <= 64'd0;
        field_bad <= {FLAGS{1'b0}};
      end
      if (beat_valid_reg) begin
        crc_reg <= crc_full;
        if ((beat_resp_reg != `GB_RESP_OKAY) && !read_error_reg) begin
          read_error_reg <= 1'b1;
          resp_reg <= beat_resp_reg;
        end
      end
      if (is_header) begin
        logn <= head_logn[4:0];
        nq <= head_nq[5:0];
        np <= head_np[3:0];
        field_bad[FlagMagic] <= (header[`GB_IMGH_MAGIC] != `GB_IMG_MAGIC) ||
            (header[`GB_IMGH_VERSION] != `GB_IMG_VERSION);
        field_bad[FlagLogn] <= (head_logn < `GB_LOGN_MIN) || (head_logn > `GB_LOGN_MAX);
        field_bad[FlagCounts] <= (head_nq < 8'd1) || (head_nq > `GB_Q_MAX) || (head_np < 8'd1) ||
            (head_np > `GB_P_MAX);
      end
      if (is_prime) begin
        arith_ok[prime_index] <= q_in_range && mu_narrow;
        psi_ok[prime_index] <= psi_below;
        psi_inv_ok[prime_index] <= psi_inv_below;
        if (used_prime) begin
          if (!q_in_range) field_bad[FlagQRange] <= 1'b1;
          if (!q_mod_ok) field_bad[FlagQMod] <= 1'b1;
          if (!mu_narrow) field_bad[FlagBarrett] <= 1'b1;
          if (!psi_below) field_bad[FlagPsi] <= 1'b1;
          if (!psi_inv_below) field_bad[FlagPsiInv] <= 1'b1;
        end
      end
      if (is_table) begin
        if (lane_bad != 8'd0) field_bad[FlagTable] <= 1'b1;
        if (next_col >= {1'b0, BasisMax}) begin
          col_reg <= next_col[5:0] - BasisMax;
          row_reg <= row_reg + 1'b1;
        end else begin
          col_reg <= next_col[5:0];
        end
      end
      if (is_keydir && (entry_bad != 2'd0)) field_bad[FlagKeydir] <= 1'b1;
      if (is_trailer && !cancel) begin
        done_valid <= 1'b1;
        done_read_error <= read_error_reg || (beat_resp_reg != `GB_RESP_OKAY);
        done_resp <= read_error_reg ? resp_reg : beat_resp_reg;
        done_crc_ok <= ((crc_trailer ^ 32'hFFFF_FFFF) == beat_data_reg[`GB_IMGT_CRC]);
      end
    end
  end

  // Pack RAM words
  reg [287:0] table_pack;
  integer pi;
  always @(*) begin
    for (pi = 0; pi < 8; pi = pi + 1) begin
      table_pack[pi*CoefW+:CoefW] = beat_data_reg[pi*64+:CoefW];
    end
  end

  always @(*) begin
    wr_prime  = is_prime;
    wr_seed   = is_prime || is_header;
    wr_table  = is_table;
    wr_keydir = is_keydir;
    wr_addr   = 9'd0;
    if (is_header) wr_addr = 9'd63;
    else if (is_prime) wr_addr = {3'd0, prime_index};
    else if (is_table) wr_addr = table_word;
    else if (is_keydir) wr_addr = {6'd0, keydir_word};
    wr_prime_data  = {psi_inv_field[35:0], psi_field[35:0], mu_field[36:0], q_field[35:0]};
    wr_seed_data   = is_header ? {192'd0, header} : beat_data_reg[`GB_IMGP_SEED];
    wr_table_data  = table_pack;
    wr_keydir_data = beat_data_reg;
  end

endmodule
