// gb_cmd netlist reset check
`timescale 1ns / 1ps
`include "gb_defs.vh"

module tb_gate_cmd;

  // Parameters of the netlist under test
  parameter integer KSR = 0;
  parameter integer SPAD_ROWS = `GB_SPAD_ROWS_FULL;

  localparam integer ResetCycles = 16;
  localparam integer CheckCycles = 12;
  localparam real HalfPeriod = 1.389;
  localparam integer SlotStateW = `GB_NUM_SLOTS * 64;

  // ID and CONFIG reads, with the reset values of the register table
  localparam integer Reads = 2;
  localparam [`GB_LITE_ADDR_W-1:0] IdAddr = 12'h000;
  localparam [`GB_LITE_ADDR_W-1:0] ConfigAddr = 12'h004;
  localparam [`GB_LITE_DATA_W-1:0] IdValue = 32'h534b4247;
  localparam [`GB_LITE_DATA_W-1:0] ConfigValue = {SPAD_ROWS[15:0], 15'd0, KSR != 0};

  reg                           clk;
  reg                           rst_n;

  // AXI4-Lite slave
  reg                           s_axil_awvalid;
  wire                          s_axil_awready;
  reg     [`GB_LITE_ADDR_W-1:0] s_axil_awaddr;
  reg     [                2:0] s_axil_awprot;
  reg                           s_axil_wvalid;
  wire                          s_axil_wready;
  reg     [`GB_LITE_DATA_W-1:0] s_axil_wdata;
  reg     [                3:0] s_axil_wstrb;
  wire                          s_axil_bvalid;
  reg                           s_axil_bready;
  wire    [                1:0] s_axil_bresp;
  reg                           s_axil_arvalid;
  wire                          s_axil_arready;
  reg     [`GB_LITE_ADDR_W-1:0] s_axil_araddr;
  reg     [                2:0] s_axil_arprot;
  wire                          s_axil_rvalid;
  reg                           s_axil_rready;
  wire    [`GB_LITE_DATA_W-1:0] s_axil_rdata;
  wire    [                1:0] s_axil_rresp;
  wire                          irq;

  // Descriptor and status clients
  wire                          desc_req_valid;
  reg                           desc_req_ready;
  wire    [               63:0] desc_req_addr;
  reg                           desc_rsp_valid;
  reg     [     `GB_DESC_W-1:0] desc_rsp_data;
  reg     [                1:0] desc_rsp_resp;
  wire                          stat_req_valid;
  reg                           stat_req_ready;
  wire    [               63:0] stat_req_addr;
  wire    [     `GB_DESC_W-1:0] stat_req_data;
  reg                           stat_done_valid;
  reg     [                1:0] stat_done_resp;

  // Sequencer side
  wire                          job_valid;
  reg                           job_ready;
  wire    [     `GB_DESC_W-1:0] job_desc;
  wire    [                1:0] job_queue;
  wire    [               31:0] job_index;
  reg                           ctx_free;
  reg     [ `GB_NUM_QUEUES-1:0] queue_busy;
  reg                           cpl_valid;
  wire                          cpl_ready;
  reg     [                1:0] cpl_queue;
  reg                           cpl_irq;
  reg     [     `GB_DESC_W-1:0] cpl_record;
  wire                          abort_valid;
  wire    [                1:0] abort_queue;

  // Parameter loads and counters
  wire                          load_valid;
  reg                           load_ready;
  wire    [                1:0] load_queue;
  wire    [                2:0] load_slot;
  wire    [               63:0] load_addr;
  reg                           load_done_valid;
  reg     [                1:0] load_done_queue;
  reg     [       `GB_ST_W-1:0] load_done_status;
  reg     [               31:0] load_done_detail;
  reg     [                2:0] load_done_slot;
  reg     [      `GB_GEN_W-1:0] load_done_gen;
  reg     [     SlotStateW-1:0] slot_state;
  reg                           ntt_busy;
  reg                           dp_idle;
  wire    [               63:0] cycle;

  integer                       unknown;
  integer                       wrong;
  integer                       in_reset_wrong;
  integer                       reads_sent;
  integer                       reads_done;
  integer                       cycle_index;
  reg                           read_taken;

  gb_cmd dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .irq             (irq),
      .desc_req_valid  (desc_req_valid),
      .desc_req_ready  (desc_req_ready),
      .desc_req_addr   (desc_req_addr),
      .desc_rsp_valid  (desc_rsp_valid),
      .desc_rsp_data   (desc_rsp_data),
      .desc_rsp_resp   (desc_rsp_resp),
      .stat_req_valid  (stat_req_valid),
      .stat_req_ready  (stat_req_ready),
      .stat_req_addr   (stat_req_addr),
      .stat_req_data   (stat_req_data),
      .stat_done_valid (stat_done_valid),
      .stat_done_resp  (stat_done_resp),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_desc        (job_desc),
      .job_queue       (job_queue),
      .job_index       (job_index),
      .ctx_free        (ctx_free),
      .queue_busy      (queue_busy),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_queue       (cpl_queue),
      .cpl_irq         (cpl_irq),
      .cpl_record      (cpl_record),
      .abort_valid     (abort_valid),
      .abort_queue     (abort_queue),
      .load_valid      (load_valid),
      .load_ready      (load_ready),
      .load_queue      (load_queue),
      .load_slot       (load_slot),
      .load_addr       (load_addr),
      .load_done_valid (load_done_valid),
      .load_done_queue (load_done_queue),
      .load_done_status(load_done_status),
      .load_done_detail(load_done_detail),
      .load_done_slot  (load_done_slot),
      .load_done_gen   (load_done_gen),
      .slot_state      (slot_state),
      .ntt_busy        (ntt_busy),
      .dp_idle         (dp_idle),
      .cycle           (cycle)
  );

  // Report an unknown control output
  task check_control;
    input [8*24-1:0] name;
    input [63:0] value;
    begin
      if ((^value) === 1'bx) begin
        $display("  cycle %0d after reset: %0s is unknown", cycle_index, name);
        unknown = unknown + 1;
      end
    end
  endtask

  // Check valids, readies, the interrupt and the cycle counter
  task check_outputs;
    begin
      check_control("s_axil_awready", {63'd0, s_axil_awready});
      check_control("s_axil_wready", {63'd0, s_axil_wready});
      check_control("s_axil_bvalid", {63'd0, s_axil_bvalid});
      check_control("s_axil_arready", {63'd0, s_axil_arready});
      check_control("s_axil_rvalid", {63'd0, s_axil_rvalid});
      check_control("irq", {63'd0, irq});
      check_control("desc_req_valid", {63'd0, desc_req_valid});
      check_control("stat_req_valid", {63'd0, stat_req_valid});
      check_control("job_valid", {63'd0, job_valid});
      check_control("cpl_ready", {63'd0, cpl_ready});
      check_control("abort_valid", {63'd0, abort_valid});
      check_control("load_valid", {63'd0, load_valid});
      check_control("cycle", cycle);
    end
  endtask

  // Check that the slave refuses transfers and irq is low in reset
  task check_in_reset;
    begin
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
          s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0 || irq !== 1'b0) begin
        $display("  in reset: awready %b wready %b arready %b bvalid %b rvalid %b irq %b",
                 s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq);
        in_reset_wrong = in_reset_wrong + 1;
      end
    end
  endtask

  // Compare a read response with the register's reset value
  task check_read;
    begin
      if (reads_done >= Reads) begin
        $display("  cycle %0d after reset: read response %0d was not asked for", cycle_index,
                 reads_done);
        wrong = wrong + 1;
      end else if (s_axil_rdata !== (reads_done == 0 ? IdValue : ConfigValue) ||
                   s_axil_rresp !== `GB_RESP_OKAY) begin
        $display("  cycle %0d after reset: read %0d gave %h response %b", cycle_index, reads_done,
                 s_axil_rdata, s_axil_rresp);
        wrong = wrong + 1;
      end
      reads_done = reads_done + 1;
    end
  endtask

  // Drive every input other than clk and rst_n to one value
  task drive_inputs;
    input value;
    begin
      s_axil_awvalid = value;
      s_axil_awaddr = {`GB_LITE_ADDR_W{value}};
      s_axil_awprot = {3{value}};
      s_axil_wvalid = value;
      s_axil_wdata = {`GB_LITE_DATA_W{value}};
      s_axil_wstrb = {4{value}};
      s_axil_bready = value;
      s_axil_arvalid = value;
      s_axil_araddr = {`GB_LITE_ADDR_W{value}};
      s_axil_arprot = {3{value}};
      s_axil_rready = value;
      desc_req_ready = value;
      desc_rsp_valid = value;
      desc_rsp_data = {`GB_DESC_W{value}};
      desc_rsp_resp = {2{value}};
      stat_req_ready = value;
      stat_done_valid = value;
      stat_done_resp = {2{value}};
      job_ready = value;
      ctx_free = value;
      queue_busy = {`GB_NUM_QUEUES{value}};
      cpl_valid = value;
      cpl_queue = {2{value}};
      cpl_irq = value;
      cpl_record = {`GB_DESC_W{value}};
      load_ready = value;
      load_done_valid = value;
      load_done_queue = {2{value}};
      load_done_status = {`GB_ST_W{value}};
      load_done_detail = {32{value}};
      load_done_slot = {3{value}};
      load_done_gen = {`GB_GEN_W{value}};
      slot_state = {SlotStateW{value}};
      ntt_busy = value;
      dp_idle = value;
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    unknown = 0;
    wrong = 0;
    in_reset_wrong = 0;
    reads_sent = 0;
    reads_done = 0;
    cycle_index = 0;

    // Hold reset with every other input unknown
    rst_n = 1'b0;
    drive_inputs(1'bx);
    $display("gb_cmd netlist with KSR = %0d and SPAD_ROWS = %0d: %0d reset cycles from unknown state",
             KSR, SPAD_ROWS, ResetCycles);
    repeat (ResetCycles) begin
      @(posedge clk);
      #(HalfPeriod / 2);
      check_in_reset;
    end

    // Release reset with idle inputs and ready sinks
    @(negedge clk);
    rst_n = 1'b1;
    drive_inputs(1'b0);
    s_axil_bready = 1'b1;
    s_axil_rready = 1'b1;
    desc_req_ready = 1'b1;
    stat_req_ready = 1'b1;
    job_ready = 1'b1;
    load_ready = 1'b1;
    ctx_free = 1'b1;
    dp_idle = 1'b1;

    // Read ID and CONFIG from the first cycle after reset
    s_axil_arvalid = 1'b1;
    s_axil_araddr = IdAddr;
    for (cycle_index = 0; cycle_index < CheckCycles; cycle_index = cycle_index + 1) begin
      #(HalfPeriod / 2);
      check_outputs;
      read_taken = s_axil_arvalid && s_axil_arready === 1'b1;
      if (s_axil_rvalid === 1'b1) check_read;
      @(negedge clk);
      if (read_taken) begin
        reads_sent = reads_sent + 1;
        s_axil_arvalid = reads_sent < Reads;
        s_axil_araddr = ConfigAddr;
      end
    end

    if (in_reset_wrong == 0) begin
      $display("AXI4-Lite slave idle and irq low after every reset edge: ok");
    end else begin
      $display("%0d reset cycles with the slave or irq active: FAIL", in_reset_wrong);
    end
    if (unknown == 0) begin
      $display("every control output known for %0d cycles after reset: ok", CheckCycles);
    end else begin
      $display("%0d unknown control output values after reset: FAIL", unknown);
    end
    if (wrong == 0 && reads_done == Reads) begin
      $display("ID and CONFIG read from the first cycle after reset: ok");
    end else begin
      $display("%0d of %0d reads, %0d wrong: FAIL", reads_done, Reads, wrong);
    end
    $finish;
  end

endmodule
