// Sequencer buffer scoreboard
`include "gb_defs.vh"

module gb_seq_board (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 start,
    input  wire                 front_start,
    input  wire                 back_start,
    input  wire                 rot,
    input  wire                 resident,
    input  wire [          6:0] wr_total,
    input  wire [          2:0] kb_pass,
    input  wire [          2:0] back_pass,
    input  wire                 ntt_issue,
    input  wire                 bconv_issue,
    // Every unit gets the whole tag; each counter decodes only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                 kmac_issue,
    input  wire [`GB_TAG_W-1:0] kmac_issue_tag,
    input  wire                 mdown_issue,
    input  wire [`GB_TAG_W-1:0] mdown_issue_tag,
    input  wire                 kexp_issue,
    input  wire                 dma_issue,
    input  wire                 dma_issue_write,
    input  wire                 dma_issue_key,
    input  wire                 dma_issue_key1,
    input  wire [          4:0] dma_issue_slot,
    input  wire                 auto_issue,
    input  wire [`GB_TAG_W-1:0] auto_issue_tag,
    input  wire                 ntt_done,
    input  wire [`GB_TAG_W-1:0] ntt_tag,
    input  wire                 bconv_done,
    input  wire [`GB_TAG_W-1:0] bconv_tag,
    input  wire                 kmac_done_valid,
    input  wire [`GB_TAG_W-1:0] kmac_tag,
    input  wire                 mdown_done,
    input  wire [`GB_TAG_W-1:0] mdown_tag,
    input  wire                 kexp_done,
    input  wire [`GB_TAG_W-1:0] kexp_tag,
    input  wire                 dma_done,
    input  wire [`GB_TAG_W-1:0] dma_tag,
    input  wire                 auto_done,
    input  wire [`GB_TAG_W-1:0] auto_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          1:0] dma_resp,
    output reg  [`GB_Q_MAX-1:0] in_ok,
    output reg  [          9:0] intt_up_done,
    output reg  [          9:0] ystep_up_done,
    output reg  [          2:0] bc_digit_done,
    output reg  [          9:0] tr_bc_done,
    output reg  [          9:0] tr_ntt_done,
    output reg  [          9:0] tr_use_done,
    output reg  [          9:0] kmac_done,
    output reg  [          9:0] kmac_all,
    output reg  [          3:0] open_ct,
    output reg  [          3:0] open_key0,
    output reg  [          3:0] open_key1,
    output reg  [          9:0] md_intt_done,
    output reg  [          9:0] md_ystep_done,
    output reg  [          1:0] md_pass_done,
    output reg  [          1:0] md_pre_done,
    output reg  [          9:0] comb_done,
    output reg  [          9:0] c_use_done,
    output reg  [          9:0] ac_use_done,
    output reg  [         31:0] kb_full,
    output reg  [         31:0] ka_full,
    output reg  [          7:0] c_full,
    output reg  [`GB_Q_MAX-1:0] c0_ok,
    output reg  [          7:0] x_full,
    output reg  [          7:0] ac_full,
    output reg  [          9:0] rd_issued,
    output reg  [          9:0] rd_done,
    output reg  [          2:0] wr_open,
    output reg  [          3:0] written_passes,
    output wire                 pass_whole,
    output reg                  rd_error,
    output reg                  wr_error,
    output reg  [          2:0] fail_pass,
    output reg  [         31:0] error_detail,
    output wire                 units_idle
);

  localparam [3:0] DMA_IN = 4'd0;
  localparam [3:0] DMA_KB = 4'd1;
  localparam [3:0] DMA_C = 4'd2;
  localparam [3:0] DMA_WR = 4'd3;

  reg [9:0] ntt_flight_reg;
  reg [9:0] bconv_flight_reg;
  reg [9:0] kmac_flight_reg;
  reg [9:0] mdown_flight_reg;
  reg [9:0] kexp_flight_reg;
  reg [9:0] dma_flight_reg;
  reg [9:0] auto_flight_reg;

  wire [3:0] ntt_kind = ntt_tag[10:7];
  wire [3:0] bconv_kind = bconv_tag[10:7];
  wire [3:0] dma_kind = dma_tag[10:7];
  wire dma_read_done = dma_done && (dma_kind != DMA_WR);
  wire dma_bad = (dma_resp == `GB_RESP_SLVERR) || (dma_resp == `GB_RESP_DECERR);
  wire [1:0] dma_port = (dma_kind != DMA_KB) ? `GB_PORT_CT :
                        dma_tag[6] ? `GB_PORT_KEY1 : `GB_PORT_KEY0;
  wire kmac_tr = kmac_done_valid && kmac_tag[10];
  wire mdown_pre = mdown_done && mdown_tag[9];
  wire mdown_tr = mdown_done && mdown_tag[8];
  wire mdown_c = mdown_done && mdown_tag[7];
  wire auto_c = auto_done && auto_tag[10];
  wire auto_x = auto_done && !auto_tag[10];
  wire auto_tr = auto_done && auto_tag[9];
  wire front_next = start || front_start;
  wire back_next = start || back_start;

  // Count the commands in flight
  always @(posedge clk) begin
    if (!rst_n || start) begin
      auto_flight_reg  <= 10'd0;
      ntt_flight_reg   <= 10'd0;
      bconv_flight_reg <= 10'd0;
      kmac_flight_reg  <= 10'd0;
      mdown_flight_reg <= 10'd0;
      kexp_flight_reg  <= 10'd0;
      dma_flight_reg   <= 10'd0;
    end else begin
      ntt_flight_reg   <= ntt_flight_reg + {9'd0, ntt_issue} - {9'd0, ntt_done};
      bconv_flight_reg <= bconv_flight_reg + {9'd0, bconv_issue} - {9'd0, bconv_done};
      kmac_flight_reg  <= kmac_flight_reg + {9'd0, kmac_issue} - {9'd0, kmac_done_valid};
      mdown_flight_reg <= mdown_flight_reg + {9'd0, mdown_issue} - {9'd0, mdown_done};
      kexp_flight_reg  <= kexp_flight_reg + {9'd0, kexp_issue} - {9'd0, kexp_done};
      dma_flight_reg   <= dma_flight_reg + {9'd0, dma_issue} - {9'd0, dma_done};
      auto_flight_reg  <= auto_flight_reg + {9'd0, auto_issue} - {9'd0, auto_done};
    end
  end

  assign units_idle = (ntt_flight_reg == 10'd0) && (bconv_flight_reg == 10'd0) &&
                      (kmac_flight_reg == 10'd0) && (mdown_flight_reg == 10'd0) &&
                      (kexp_flight_reg == 10'd0) && (dma_flight_reg == 10'd0) &&
                      (auto_flight_reg == 10'd0);

  // Mark buffers complete
  // The input stays in the region for every pass of a rotation job
  always @(posedge clk) begin
    if (!rst_n || start) begin
      in_ok <= {`GB_Q_MAX{1'b0}};
    end else if (dma_done && (dma_kind == DMA_IN)) begin
      in_ok[dma_tag[5:0]] <= 1'b1;
    end
  end

  // A resident c0 stays complete for every pass
  always @(posedge clk) begin
    if (!rst_n || start) begin
      c0_ok <= {`GB_Q_MAX{1'b0}};
    end else if (dma_done && (dma_kind == DMA_C) && resident) begin
      c0_ok[dma_tag[5:0]] <= 1'b1;
    end
  end

  // Count the key inner products of the front's pass
  always @(posedge clk) begin
    if (!rst_n || front_next) begin
      kmac_done <= 10'd0;
    end else if (kmac_done_valid) begin
      kmac_done <= kmac_done + 10'd1;
    end
  end

  // Count every key inner product of the job, which frees the key rings
  // The key rings are filled in key order across passes, so their producers compare their
  // own job-wide counts with this one modulo 1024.
  always @(posedge clk) begin
    if (!rst_n || start) begin
      kmac_all <= 10'd0;
    end else if (kmac_done_valid) begin
      kmac_all <= kmac_all + 10'd1;
    end
  end

  // Track the key b, key a and x rings across passes
  always @(posedge clk) begin
    if (!rst_n || start) begin
      kb_full <= 32'd0;
      ka_full <= 32'd0;
      x_full  <= 8'd0;
    end else begin
      // Consumers empty ring limbs at issue, producers fill them at completion
      if (kmac_issue) begin
        kb_full[kmac_issue_tag[9:5]] <= 1'b0;
        ka_full[kmac_issue_tag[4:0]] <= 1'b0;
      end
      if (kmac_issue && rot) begin
        x_full[kmac_issue_tag[7:5]] <= 1'b0;
      end
      if (auto_x) begin
        x_full[auto_tag[2:0]] <= 1'b1;
      end
      if (dma_done && (dma_kind == DMA_KB)) begin
        kb_full[dma_tag[4:0]] <= 1'b1;
      end
      if (kexp_done) begin
        ka_full[kexp_tag[4:0]] <= 1'b1;
      end
    end
  end

  // Count the open reads of each port from issue to completion
  wire ct_issue = dma_issue && !dma_issue_write && !dma_issue_key;
  wire key0_issue = dma_issue && dma_issue_key && !dma_issue_key1;
  wire key1_issue = dma_issue && dma_issue_key1;
  wire ct_done = dma_read_done && (dma_kind != DMA_KB);
  wire key0_done = dma_read_done && (dma_kind == DMA_KB) && !dma_tag[6];
  wire key1_done = dma_read_done && (dma_kind == DMA_KB) && dma_tag[6];

  always @(posedge clk) begin
    if (!rst_n || start) begin
      open_ct   <= 4'd0;
      open_key0 <= 4'd0;
      open_key1 <= 4'd0;
    end else begin
      open_ct   <= open_ct + {3'd0, ct_issue} - {3'd0, ct_done};
      open_key0 <= open_key0 + {3'd0, key0_issue} - {3'd0, key0_done};
      open_key1 <= open_key1 + {3'd0, key1_issue} - {3'd0, key1_done};
    end
  end

  // Remember the pass of every key b ring limb in flight
  reg [2:0] kb_pass_reg[0:31];

  always @(posedge clk) begin
    if (dma_issue && dma_issue_key) begin
      kb_pass_reg[dma_issue_slot] <= kb_pass;
    end
  end

  // Counts of the back of a pass: ModUp and ModDown, c rings, input and c reads, write-back
  always @(posedge clk) begin
    if (!rst_n || back_next) begin
      intt_up_done  <= 10'd0;
      ystep_up_done <= 10'd0;
      bc_digit_done <= 3'd0;
      tr_bc_done    <= 10'd0;
      tr_ntt_done   <= 10'd0;
      tr_use_done   <= 10'd0;
      md_intt_done  <= 10'd0;
      md_ystep_done <= 10'd0;
      md_pass_done  <= 2'd0;
      md_pre_done   <= 2'd0;
      comb_done     <= 10'd0;
      c_use_done    <= 10'd0;
      ac_use_done   <= 10'd0;
      c_full        <= 8'd0;
      ac_full       <= 8'd0;
      rd_issued     <= 10'd0;
      rd_done       <= 10'd0;
    end else begin
      if (ntt_done) begin
        case (ntt_kind)
          4'd0: intt_up_done <= intt_up_done + 10'd1;
          4'd1: tr_ntt_done <= tr_ntt_done + 10'd1;
          default: md_intt_done <= md_intt_done + 10'd1;
        endcase
      end
      if (bconv_done) begin
        if (bconv_kind == 4'd1) begin
          ystep_up_done <= ystep_up_done + 10'd1;
        end
        if (bconv_kind == 4'd4) begin
          md_ystep_done <= md_ystep_done + 10'd1;
        end
        if ((bconv_kind == 4'd2) || (bconv_kind == 4'd3) || (bconv_kind == 4'd5)) begin
          tr_bc_done <= tr_bc_done + 10'd1;
        end
        if (bconv_kind == 4'd3) begin
          bc_digit_done <= bc_digit_done + 3'd1;
        end
        if (bconv_kind == 4'd5) begin
          md_pass_done <= md_pass_done + 2'd1;
        end
      end
      tr_use_done <= tr_use_done + {9'd0, kmac_tr} + {9'd0, mdown_tr} + {9'd0, auto_tr};
      if (mdown_pre) begin
        md_pre_done <= md_pre_done + 2'd1;
      end
      if (mdown_tr) begin
        comb_done <= comb_done + 10'd1;
      end
      // A rotation job passes c0 through gb_auto, which then empties the c ring
      if (rot ? auto_c : mdown_c) begin
        c_use_done <= c_use_done + 10'd1;
      end
      if (mdown_c) begin
        ac_use_done <= ac_use_done + 10'd1;
      end
      if (dma_issue && !dma_issue_write && !dma_issue_key) begin
        rd_issued <= rd_issued + 10'd1;
      end
      if (dma_read_done && (dma_kind != DMA_KB)) begin
        rd_done <= rd_done + 10'd1;
      end

      // Consumers empty ring limbs at issue, producers fill them at completion
      if (mdown_issue && mdown_issue_tag[7] && !rot) begin
        c_full[mdown_issue_tag[2:0]] <= 1'b0;
      end
      if (mdown_issue && mdown_issue_tag[7] && rot) begin
        ac_full[mdown_issue_tag[2:0]] <= 1'b0;
      end
      if (auto_issue && auto_issue_tag[10]) begin
        c_full[auto_issue_tag[2:0]] <= 1'b0;
      end
      if (auto_c) begin
        ac_full[auto_tag[2:0]] <= 1'b1;
      end
      if (dma_done && (dma_kind == DMA_C) && !resident) begin
        c_full[dma_tag[2:0]] <= 1'b1;
      end
    end
  end

  // Count the write-back by the pass it completes
  // The tail of a job with two pairs moves on once its writes are issued, so the last writes
  // of a pass can complete behind it. The ciphertext port completes in command order, so the
  // completions are counted oldest pass first.
  wire wr_issue = dma_issue && dma_issue_write;
  wire wr_complete = dma_done && (dma_kind == DMA_WR);
  wire pass_written;
  reg [6:0] wr_done_reg;
  reg wr_bad_reg;

  assign pass_written = wr_complete && (wr_done_reg == wr_total - 7'd1);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      wr_open        <= 3'd0;
      wr_done_reg    <= 7'd0;
      written_passes <= 4'd0;
      wr_bad_reg     <= 1'b0;
    end else begin
      wr_open <= wr_open + {2'd0, wr_issue} - {2'd0, wr_complete};
      if (wr_complete) begin
        wr_done_reg <= pass_written ? 7'd0 : wr_done_reg + 7'd1;
      end
      if (pass_written) begin
        written_passes <= written_passes + 4'd1;
      end
      if (wr_complete && dma_bad) begin
        wr_bad_reg <= 1'b1;
      end
    end
  end

  // A pass is written whole when no write of the job has failed up to its last completion
  assign pass_whole = pass_written && !dma_bad && !wr_bad_reg;

  // Keep the first error response for the record, and the earliest pass that failed
  // A key b read belongs to the pass it was fetched for, which can be ahead of the key inner
  // product. A c or input read belongs to the back's pass, because the back does not move on
  // while its reads are in flight, and a write to the oldest pass not yet written.
  wire [2:0] bad_pass = (dma_kind == DMA_KB) ? kb_pass_reg[dma_tag[4:0]] :
                        (dma_kind == DMA_WR) ? written_passes[2:0] : back_pass;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      rd_error     <= 1'b0;
      wr_error     <= 1'b0;
      error_detail <= 32'd0;
      fail_pass    <= 3'd0;
    end else if (dma_done && dma_bad) begin
      if (!rd_error && !wr_error) begin
        rd_error     <= (dma_kind != DMA_WR);
        wr_error     <= (dma_kind == DMA_WR);
        error_detail <= {28'd0, dma_port, dma_resp};
        fail_pass    <= bad_pass;
      end else if (bad_pass < fail_pass) begin
        fail_pass <= bad_pass;
      end
    end
  end

endmodule
