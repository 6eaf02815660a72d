// Parameter unit: eight double-buffered slots
`include "gb_defs.vh"

module gb_param (
    input  wire                        clk,
    input  wire                        rst_n,
    // Loads from the command unit
    input  wire                        load_valid,
    output wire                        load_ready,
    input  wire [                 1:0] load_queue,
    input  wire [                 2:0] load_slot,
    input  wire [                63:0] load_addr,
    input  wire                        abort_valid,
    input  wire [                 1:0] abort_queue,
    output wire                        load_done_valid,
    output wire [                 1:0] load_done_queue,
    output wire [        `GB_ST_W-1:0] load_done_status,
    output wire [                31:0] load_done_detail,
    output wire [                 2:0] load_done_slot,
    output wire [       `GB_GEN_W-1:0] load_done_gen,
    // Image client of the DMA
    output wire                        img_req_valid,
    input  wire                        img_req_ready,
    output wire [                63:0] img_req_addr,
    output wire                        img_cancel,
    input  wire                        img_busy,
    input  wire                        img_beat_valid,
    input  wire [               511:0] img_beat_data,
    input  wire                        img_beat_last,
    input  wire [                 1:0] img_beat_resp,
    // References
    input  wire                        acq_valid,
    input  wire [                 2:0] acq_slot,
    output wire                        acq_ok,
    output wire                        acq_image,
    output wire [       `GB_GEN_W-1:0] acq_gen,
    input  wire                        rel_valid,
    input  wire [                 2:0] rel_slot,
    input  wire                        rel_image,
    // Constant read port of the sequencer
    input  wire                        seq_prd_req_valid,
    output wire                        seq_prd_req_ready,
    input  wire [                 2:0] seq_prd_req_slot,
    input  wire                        seq_prd_req_image,
    input  wire [  `GB_PRD_KIND_W-1:0] seq_prd_req_kind,
    input  wire [     `GB_BASIS_W-1:0] seq_prd_req_index_a,
    input  wire [     `GB_BASIS_W-1:0] seq_prd_req_index_b,
    output wire                        seq_prd_rsp_valid,
    output wire [  `GB_PRD_DATA_W-1:0] seq_prd_rsp_data,
    // Constant read port of the basis converter
    input  wire                        bconv_prd_req_valid,
    output wire                        bconv_prd_req_ready,
    input  wire [                 2:0] bconv_prd_req_slot,
    input  wire                        bconv_prd_req_image,
    input  wire [  `GB_PRD_KIND_W-1:0] bconv_prd_req_kind,
    input  wire [     `GB_BASIS_W-1:0] bconv_prd_req_index_a,
    input  wire [     `GB_BASIS_W-1:0] bconv_prd_req_index_b,
    output wire                        bconv_prd_rsp_valid,
    output wire [  `GB_PRD_DATA_W-1:0] bconv_prd_rsp_data,
    // Slot state
    output wire [`GB_NUM_SLOTS*64-1:0] slot_state
);

  localparam integer Queues = `GB_NUM_QUEUES;
  localparam integer Flags = 10;

  // Image address of each queue's load
  reg [63:12] addr_reg[0:Queues-1];
  integer ai;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ai = 0; ai < Queues; ai = ai + 1) addr_reg[ai] <= 52'd0;
    end else if (load_valid && load_ready) begin
      addr_reg[load_queue] <= load_addr[63:12];
    end
  end

  // The image address is 4 KiB aligned.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        11:0] addr_offset_unused = load_addr[11:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot control
  wire                start_valid;
  wire [         1:0] start_queue;
  wire [         2:0] start_slot;
  wire                start_image;
  wire                load_idle;
  wire                check_idle;
  wire                cancel;
  reg                 fin_valid;
  reg  [`GB_ST_W-1:0] fin_status;
  reg  [        31:0] fin_detail;

  gb_param_ctrl u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .load_valid(load_valid),
      .load_ready(load_ready),
      .load_queue(load_queue),
      .load_slot(load_slot),
      .abort_valid(abort_valid),
      .abort_queue(abort_queue),
      .start_valid(start_valid),
      .start_queue(start_queue),
      .start_slot(start_slot),
      .start_image(start_image),
      .start_ready(load_idle && check_idle),
      // The loader tracks its own activity.
      /* verilator lint_off PINCONNECTEMPTY */
      .busy(),
      /* verilator lint_on PINCONNECTEMPTY */
      .cancel_valid(cancel),
      .fin_valid(fin_valid),
      .fin_status(fin_status),
      .fin_detail(fin_detail),
      .load_done_valid(load_done_valid),
      .load_done_queue(load_done_queue),
      .load_done_status(load_done_status),
      .load_done_detail(load_done_detail),
      .load_done_slot(load_done_slot),
      .load_done_gen(load_done_gen),
      .acq_valid(acq_valid),
      .acq_slot(acq_slot),
      .acq_ok(acq_ok),
      .acq_image(acq_image),
      .acq_gen(acq_gen),
      .rel_valid(rel_valid),
      .rel_slot(rel_slot),
      .rel_image(rel_image),
      .slot_state(slot_state)
  );

  // Image reader
  wire             wr_prime;
  wire             wr_seed;
  wire             wr_table;
  wire             wr_keydir;
  wire [      2:0] wr_slot;
  wire             wr_image;
  wire [      8:0] wr_addr;
  wire [    144:0] wr_prime_data;
  wire [    255:0] wr_seed_data;
  wire [    287:0] wr_table_data;
  wire [    511:0] wr_keydir_data;
  wire [      4:0] logn;
  wire [      5:0] nq;
  wire [      3:0] np;
  wire [     63:0] arith_ok;
  wire [     63:0] psi_ok;
  wire [     63:0] psi_inv_ok;
  wire [Flags-1:0] field_bad;
  wire             read_done;
  wire             read_error;
  wire [      1:0] read_resp;
  wire             crc_ok;

  gb_param_load #(
      .FLAGS(Flags)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_valid),
      .start_slot(start_slot),
      .start_image(start_image),
      .start_addr(addr_reg[start_queue]),
      .idle(load_idle),
      .cancel(cancel),
      .img_req_valid(img_req_valid),
      .img_req_ready(img_req_ready),
      .img_req_addr(img_req_addr),
      .img_busy(img_busy),
      .img_beat_valid(img_beat_valid),
      .img_beat_data(img_beat_data),
      .img_beat_last(img_beat_last),
      .img_beat_resp(img_beat_resp),
      .wr_prime(wr_prime),
      .wr_seed(wr_seed),
      .wr_table(wr_table),
      .wr_keydir(wr_keydir),
      .wr_slot(wr_slot),
      .wr_image(wr_image),
      .wr_addr(wr_addr),
      .wr_prime_data(wr_prime_data),
      .wr_seed_data(wr_seed_data),
      .wr_table_data(wr_table_data),
      .wr_keydir_data(wr_keydir_data),
      .logn(logn),
      .nq(nq),
      .np(np),
      .arith_ok(arith_ok),
      .psi_ok(psi_ok),
      .psi_inv_ok(psi_inv_ok),
      .field_bad(field_bad),
      .done_valid(read_done),
      .done_read_error(read_error),
      .done_resp(read_resp),
      .done_crc_ok(crc_ok)
  );

  // Legality checks and derived constants
  wire                  chk_req_valid;
  wire                  chk_req_ready;
  wire [           2:0] chk_req_slot;
  wire                  chk_req_image;
  wire [           8:0] chk_req_word;
  wire [         287:0] chk_rsp_word;
  wire                  der_we;
  wire [           2:0] der_slot;
  wire                  der_image;
  wire [           6:0] der_addr;
  wire [`GB_COEF_W-1:0] der_data;
  wire                  check_done;
  wire [           7:0] check_code;

  gb_param_check #(
      .FLAGS(Flags)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .go_valid(read_done && !read_error && crc_ok),
      .cancel(cancel),
      .idle(check_idle),
      .go_slot(wr_slot),
      .go_image(wr_image),
      .logn(logn),
      .nq(nq),
      .np(np),
      .arith_ok(arith_ok),
      .psi_ok(psi_ok),
      .psi_inv_ok(psi_inv_ok),
      .field_bad(field_bad),
      .wr_prime(wr_prime),
      .wr_index(wr_addr[5:0]),
      .wr_prime_data(wr_prime_data),
      .chk_req_valid(chk_req_valid),
      .chk_req_ready(chk_req_ready),
      .chk_req_slot(chk_req_slot),
      .chk_req_image(chk_req_image),
      .chk_req_word(chk_req_word),
      .chk_rsp_word(chk_rsp_word),
      .der_we(der_we),
      .der_slot(der_slot),
      .der_image(der_image),
      .der_addr(der_addr),
      .der_data(der_data),
      .fin_valid(check_done),
      .fin_code(check_code)
  );

  // Stop the image read of a cancelled load
  assign img_cancel = cancel;

  // Report the first failure in order: read, CRC, legality
  always @(*) begin
    fin_valid  = 1'b0;
    fin_status = `GB_ST_OK;
    fin_detail = 32'd0;
    if (read_done && read_error) begin
      fin_valid  = 1'b1;
      fin_status = `GB_ST_PARAM_READ;
      fin_detail = {28'd0, `GB_PORT_CT, read_resp};
    end else if (read_done && !crc_ok) begin
      fin_valid  = 1'b1;
      fin_status = `GB_ST_PARAM_CRC;
    end else if (check_done) begin
      fin_valid  = 1'b1;
      fin_status = (check_code == 8'd0) ? `GB_ST_OK : `GB_ST_PARAM_ILLEGAL;
      fin_detail = {24'd0, check_code};
    end
  end

  // Image RAMs and read ports
  gb_param_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .wr_prime(wr_prime),
      .wr_seed(wr_seed),
      .wr_table(wr_table),
      .wr_keydir(wr_keydir),
      .wr_slot(wr_slot),
      .wr_image(wr_image),
      .wr_addr(wr_addr),
      .wr_prime_data(wr_prime_data),
      .wr_seed_data(wr_seed_data),
      .wr_table_data(wr_table_data),
      .wr_keydir_data(wr_keydir_data),
      .der_we(der_we),
      .der_slot(der_slot),
      .der_image(der_image),
      .der_addr(der_addr),
      .der_data(der_data),
      .chk_req_valid(chk_req_valid),
      .chk_req_ready(chk_req_ready),
      .chk_req_slot(chk_req_slot),
      .chk_req_image(chk_req_image),
      .chk_req_word(chk_req_word),
      .chk_rsp_word(chk_rsp_word),
      .seq_prd_req_valid(seq_prd_req_valid),
      .seq_prd_req_ready(seq_prd_req_ready),
      .seq_prd_req_slot(seq_prd_req_slot),
      .seq_prd_req_image(seq_prd_req_image),
      .seq_prd_req_kind(seq_prd_req_kind),
      .seq_prd_req_index_a(seq_prd_req_index_a),
      .seq_prd_req_index_b(seq_prd_req_index_b),
      .seq_prd_rsp_valid(seq_prd_rsp_valid),
      .seq_prd_rsp_data(seq_prd_rsp_data),
      .bconv_prd_req_valid(bconv_prd_req_valid),
      .bconv_prd_req_ready(bconv_prd_req_ready),
      .bconv_prd_req_slot(bconv_prd_req_slot),
      .bconv_prd_req_image(bconv_prd_req_image),
      .bconv_prd_req_kind(bconv_prd_req_kind),
      .bconv_prd_req_index_a(bconv_prd_req_index_a),
      .bconv_prd_req_index_b(bconv_prd_req_index_b),
      .bconv_prd_rsp_valid(bconv_prd_rsp_valid),
      .bconv_prd_rsp_data(bconv_prd_rsp_data)
  );

endmodule
