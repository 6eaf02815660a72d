// Top-level reset check with unit netlists
`timescale 1ns / 1ps
`include "gb_defs.vh"

module tb_gate_top;

  parameter integer SPAD_ROWS = 304;

  localparam integer ResetCycles = 16;
  localparam integer CheckCycles = 16;
  localparam real HalfPeriod = 1.389;

  // ID and CONFIG reads, with the reset values of the register table for the KSR build
  localparam integer Reads = 2;
  localparam [`GB_LITE_ADDR_W-1:0] IdAddr = 12'h000;
  localparam [`GB_LITE_ADDR_W-1:0] ConfigAddr = 12'h004;
  localparam [`GB_LITE_DATA_W-1:0] IdValue = 32'h534b4247;
  localparam [`GB_LITE_DATA_W-1:0] ConfigValue = {SPAD_ROWS[15:0], 15'd0, 1'b1};

  reg                           clk;
  reg                           rst_n;
  wire                          irq;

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

  // Ciphertext master
  wire                          m_ct_awvalid;
  reg                           m_ct_awready;
  wire    [   `GB_AXI_ID_W-1:0] m_ct_awid;
  wire    [ `GB_AXI_ADDR_W-1:0] m_ct_awaddr;
  wire    [                7:0] m_ct_awlen;
  wire    [                2:0] m_ct_awsize;
  wire    [                1:0] m_ct_awburst;
  wire    [                3:0] m_ct_awcache;
  wire    [                2:0] m_ct_awprot;
  wire                          m_ct_wvalid;
  reg                           m_ct_wready;
  wire    [ `GB_AXI_DATA_W-1:0] m_ct_wdata;
  wire    [ `GB_AXI_STRB_W-1:0] m_ct_wstrb;
  wire                          m_ct_wlast;
  reg                           m_ct_bvalid;
  wire                          m_ct_bready;
  reg     [   `GB_AXI_ID_W-1:0] m_ct_bid;
  reg     [                1:0] m_ct_bresp;
  wire                          m_ct_arvalid;
  reg                           m_ct_arready;
  wire    [   `GB_AXI_ID_W-1:0] m_ct_arid;
  wire    [ `GB_AXI_ADDR_W-1:0] m_ct_araddr;
  wire    [                7:0] m_ct_arlen;
  wire    [                2:0] m_ct_arsize;
  wire    [                1:0] m_ct_arburst;
  wire    [                3:0] m_ct_arcache;
  wire    [                2:0] m_ct_arprot;
  reg                           m_ct_rvalid;
  wire                          m_ct_rready;
  reg     [   `GB_AXI_ID_W-1:0] m_ct_rid;
  reg     [ `GB_AXI_DATA_W-1:0] m_ct_rdata;
  reg     [                1:0] m_ct_rresp;
  reg                           m_ct_rlast;

  // Key masters
  wire                          m_key0_arvalid;
  reg                           m_key0_arready;
  wire    [   `GB_AXI_ID_W-1:0] m_key0_arid;
  wire    [ `GB_AXI_ADDR_W-1:0] m_key0_araddr;
  wire    [                7:0] m_key0_arlen;
  wire    [                2:0] m_key0_arsize;
  wire    [                1:0] m_key0_arburst;
  wire    [                3:0] m_key0_arcache;
  wire    [                2:0] m_key0_arprot;
  reg                           m_key0_rvalid;
  wire                          m_key0_rready;
  reg     [   `GB_AXI_ID_W-1:0] m_key0_rid;
  reg     [ `GB_AXI_DATA_W-1:0] m_key0_rdata;
  reg     [                1:0] m_key0_rresp;
  reg                           m_key0_rlast;
  wire                          m_key1_arvalid;
  reg                           m_key1_arready;
  wire    [   `GB_AXI_ID_W-1:0] m_key1_arid;
  wire    [ `GB_AXI_ADDR_W-1:0] m_key1_araddr;
  wire    [                7:0] m_key1_arlen;
  wire    [                2:0] m_key1_arsize;
  wire    [                1:0] m_key1_arburst;
  wire    [                3:0] m_key1_arcache;
  wire    [                2:0] m_key1_arprot;
  reg                           m_key1_rvalid;
  wire                          m_key1_rready;
  reg     [   `GB_AXI_ID_W-1:0] m_key1_rid;
  reg     [ `GB_AXI_DATA_W-1:0] m_key1_rdata;
  reg     [                1:0] m_key1_rresp;
  reg                           m_key1_rlast;

  integer                       unknown;
  integer                       wrong;
  integer                       in_reset_wrong;
  integer                       reads_sent;
  integer                       reads_done;
  integer                       cycle_index;
  reg                           read_taken;

  gb_top #(
      .KSR           (1),
      .SPAD_ROWS     (SPAD_ROWS),
      .ONE_LIMB_RINGS(0)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .irq           (irq),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_ct_awvalid  (m_ct_awvalid),
      .m_ct_awready  (m_ct_awready),
      .m_ct_awid     (m_ct_awid),
      .m_ct_awaddr   (m_ct_awaddr),
      .m_ct_awlen    (m_ct_awlen),
      .m_ct_awsize   (m_ct_awsize),
      .m_ct_awburst  (m_ct_awburst),
      .m_ct_awcache  (m_ct_awcache),
      .m_ct_awprot   (m_ct_awprot),
      .m_ct_wvalid   (m_ct_wvalid),
      .m_ct_wready   (m_ct_wready),
      .m_ct_wdata    (m_ct_wdata),
      .m_ct_wstrb    (m_ct_wstrb),
      .m_ct_wlast    (m_ct_wlast),
      .m_ct_bvalid   (m_ct_bvalid),
      .m_ct_bready   (m_ct_bready),
      .m_ct_bid      (m_ct_bid),
      .m_ct_bresp    (m_ct_bresp),
      .m_ct_arvalid  (m_ct_arvalid),
      .m_ct_arready  (m_ct_arready),
      .m_ct_arid     (m_ct_arid),
      .m_ct_araddr   (m_ct_araddr),
      .m_ct_arlen    (m_ct_arlen),
      .m_ct_arsize   (m_ct_arsize),
      .m_ct_arburst  (m_ct_arburst),
      .m_ct_arcache  (m_ct_arcache),
      .m_ct_arprot   (m_ct_arprot),
      .m_ct_rvalid   (m_ct_rvalid),
      .m_ct_rready   (m_ct_rready),
      .m_ct_rid      (m_ct_rid),
      .m_ct_rdata    (m_ct_rdata),
      .m_ct_rresp    (m_ct_rresp),
      .m_ct_rlast    (m_ct_rlast),
      .m_key0_arvalid(m_key0_arvalid),
      .m_key0_arready(m_key0_arready),
      .m_key0_arid   (m_key0_arid),
      .m_key0_araddr (m_key0_araddr),
      .m_key0_arlen  (m_key0_arlen),
      .m_key0_arsize (m_key0_arsize),
      .m_key0_arburst(m_key0_arburst),
      .m_key0_arcache(m_key0_arcache),
      .m_key0_arprot (m_key0_arprot),
      .m_key0_rvalid (m_key0_rvalid),
      .m_key0_rready (m_key0_rready),
      .m_key0_rid    (m_key0_rid),
      .m_key0_rdata  (m_key0_rdata),
      .m_key0_rresp  (m_key0_rresp),
      .m_key0_rlast  (m_key0_rlast),
      .m_key1_arvalid(m_key1_arvalid),
      .m_key1_arready(m_key1_arready),
      .m_key1_arid   (m_key1_arid),
      .m_key1_araddr (m_key1_araddr),
      .m_key1_arlen  (m_key1_arlen),
      .m_key1_arsize (m_key1_arsize),
      .m_key1_arburst(m_key1_arburst),
      .m_key1_arcache(m_key1_arcache),
      .m_key1_arprot (m_key1_arprot),
      .m_key1_rvalid (m_key1_rvalid),
      .m_key1_rready (m_key1_rready),
      .m_key1_rid    (m_key1_rid),
      .m_key1_rdata  (m_key1_rdata),
      .m_key1_rresp  (m_key1_rresp),
      .m_key1_rlast  (m_key1_rlast)
  );

  // Report an unknown control signal
  task check_control;
    input [8*24-1:0] name;
    input [511:0] value;
    begin
      if ((^value) === 1'bx) begin
        $display("  cycle %0d after reset: %0s is unknown", cycle_index, name);
        unknown = unknown + 1;
      end
    end
  endtask

  // Check the control outputs of the ports
  task check_ports;
    begin
      check_control("irq", {511'd0, irq});
      check_control("s_axil_awready", {511'd0, s_axil_awready});
      check_control("s_axil_wready", {511'd0, s_axil_wready});
      check_control("s_axil_bvalid", {511'd0, s_axil_bvalid});
      check_control("s_axil_arready", {511'd0, s_axil_arready});
      check_control("s_axil_rvalid", {511'd0, s_axil_rvalid});
      check_control("m_ct_awvalid", {511'd0, m_ct_awvalid});
      check_control("m_ct_wvalid", {511'd0, m_ct_wvalid});
      check_control("m_ct_bready", {511'd0, m_ct_bready});
      check_control("m_ct_arvalid", {511'd0, m_ct_arvalid});
      check_control("m_ct_rready", {511'd0, m_ct_rready});
      check_control("m_key0_arvalid", {511'd0, m_key0_arvalid});
      check_control("m_key0_rready", {511'd0, m_key0_rready});
      check_control("m_key1_arvalid", {511'd0, m_key1_arvalid});
      check_control("m_key1_rready", {511'd0, m_key1_rready});
    end
  endtask

  // Check the control outputs of gb_cmd, gb_seq and gb_param inside the top level
  task check_units;
    begin
      check_control("cmd desc_req_valid", {511'd0, dut.desc_req_valid});
      check_control("cmd stat_req_valid", {511'd0, dut.stat_req_valid});
      check_control("cmd job_valid", {511'd0, dut.job_valid});
      check_control("cmd cpl_ready", {511'd0, dut.cpl_ready});
      check_control("cmd abort_valid", {511'd0, dut.abort_valid});
      check_control("cmd load_valid", {511'd0, dut.load_valid});
      check_control("cmd cycle", {448'd0, dut.cycle});
      check_control("seq job_ready", {511'd0, dut.job_ready});
      check_control("seq ctx_free", {511'd0, dut.ctx_free});
      check_control("seq queue_busy", {508'd0, dut.queue_busy});
      check_control("seq cpl_valid", {511'd0, dut.cpl_valid});
      check_control("seq dp_idle", {511'd0, dut.dp_idle});
      check_control("seq acq_valid", {511'd0, dut.acq_valid});
      check_control("seq rel_valid", {511'd0, dut.rel_valid});
      check_control("seq prd_req_valid", {511'd0, dut.seq_prd_req_valid});
      check_control("seq ntt_cmd_valid", {511'd0, dut.ntt_cmd_valid});
      check_control("seq bconv_cmd_valid", {511'd0, dut.bconv_cmd_valid});
      check_control("seq kmac_cmd_valid", {511'd0, dut.kmac_cmd_valid});
      check_control("seq mdown_cmd_valid", {511'd0, dut.mdown_cmd_valid});
      check_control("seq kexp_cmd_valid", {511'd0, dut.kexp_cmd_valid});
      check_control("seq dma_cmd_valid", {511'd0, dut.dma_cmd_valid});
      check_control("seq auto_cmd_valid", {511'd0, dut.auto_cmd_valid});
      check_control("param load_ready", {511'd0, dut.load_ready});
      check_control("param load_done_valid", {511'd0, dut.load_done_valid});
      check_control("param img_req_valid", {511'd0, dut.img_req_valid});
      check_control("param seq_prd_req_ready", {511'd0, dut.seq_prd_req_ready});
      check_control("param seq_prd_rsp_valid", {511'd0, dut.seq_prd_rsp_valid});
      check_control("param bc_prd_req_ready", {511'd0, dut.bconv_prd_req_ready});
      check_control("param bc_prd_rsp_valid", {511'd0, dut.bconv_prd_rsp_valid});
      check_control("param slot_state", dut.slot_state);
    end
  endtask

  // Check the handshakes that gb_cmd and gb_seq receive from the other units
  task check_unit_inputs;
    begin
      check_control("desc_req_ready", {511'd0, dut.desc_req_ready});
      check_control("desc_rsp_valid", {511'd0, dut.desc_rsp_valid});
      check_control("stat_req_ready", {511'd0, dut.stat_req_ready});
      check_control("stat_done_valid", {511'd0, dut.stat_done_valid});
      check_control("ntt_busy", {511'd0, dut.ntt_busy});
      check_control("ntt_cmd_ready", {511'd0, dut.ntt_cmd_ready});
      check_control("ntt_done_valid", {511'd0, dut.ntt_done_valid});
      check_control("bconv_cmd_ready", {511'd0, dut.bconv_cmd_ready});
      check_control("bconv_done_valid", {511'd0, dut.bconv_done_valid});
      check_control("kmac_cmd_ready", {511'd0, dut.kmac_cmd_ready});
      check_control("kmac_done_valid", {511'd0, dut.kmac_done_valid});
      check_control("mdown_cmd_ready", {511'd0, dut.mdown_cmd_ready});
      check_control("mdown_done_valid", {511'd0, dut.mdown_done_valid});
      check_control("kexp_cmd_ready", {511'd0, dut.kexp_cmd_ready});
      check_control("kexp_done_valid", {511'd0, dut.kexp_done_valid});
      check_control("dma_cmd_ready", {511'd0, dut.dma_cmd_ready});
      check_control("dma_done_valid", {511'd0, dut.dma_done_valid});
      check_control("auto_cmd_ready", {511'd0, dut.auto_cmd_ready});
      check_control("auto_done_valid", {511'd0, dut.auto_done_valid});
    end
  endtask

  // Check that every port refuses transfers and irq is low in reset
  task check_in_reset;
    begin
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
          s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0 || irq !== 1'b0) begin
        $display("  in reset: awready %b wready %b arready %b bvalid %b rvalid %b irq %b",
                 s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid, irq);
        in_reset_wrong = in_reset_wrong + 1;
      end
      if (m_ct_awvalid !== 1'b0 || m_ct_wvalid !== 1'b0 || m_ct_bready !== 1'b0 ||
          m_ct_arvalid !== 1'b0 || m_ct_rready !== 1'b0 || m_key0_arvalid !== 1'b0 ||
          m_key0_rready !== 1'b0 || m_key1_arvalid !== 1'b0 || m_key1_rready !== 1'b0) begin
        $display("  in reset: ct aw %b w %b b %b ar %b r %b, key0 ar %b r %b, key1 ar %b r %b",
                 m_ct_awvalid, m_ct_wvalid, m_ct_bready, m_ct_arvalid, m_ct_rready, m_key0_arvalid,
                 m_key0_rready, m_key1_arvalid, m_key1_rready);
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
      s_axil_awaddr  = {`GB_LITE_ADDR_W{value}};
      s_axil_awprot  = {3{value}};
      s_axil_wvalid  = value;
      s_axil_wdata   = {`GB_LITE_DATA_W{value}};
      s_axil_wstrb   = {4{value}};
      s_axil_bready  = value;
      s_axil_arvalid = value;
      s_axil_araddr  = {`GB_LITE_ADDR_W{value}};
      s_axil_arprot  = {3{value}};
      s_axil_rready  = value;
      m_ct_awready   = value;
      m_ct_wready    = value;
      m_ct_bvalid    = value;
      m_ct_bid       = {`GB_AXI_ID_W{value}};
      m_ct_bresp     = {2{value}};
      m_ct_arready   = value;
      m_ct_rvalid    = value;
      m_ct_rid       = {`GB_AXI_ID_W{value}};
      m_ct_rdata     = {`GB_AXI_DATA_W{value}};
      m_ct_rresp     = {2{value}};
      m_ct_rlast     = value;
      m_key0_arready = value;
      m_key0_rvalid  = value;
      m_key0_rid     = {`GB_AXI_ID_W{value}};
      m_key0_rdata   = {`GB_AXI_DATA_W{value}};
      m_key0_rresp   = {2{value}};
      m_key0_rlast   = value;
      m_key1_arready = value;
      m_key1_rvalid  = value;
      m_key1_rid     = {`GB_AXI_ID_W{value}};
      m_key1_rdata   = {`GB_AXI_DATA_W{value}};
      m_key1_rresp   = {2{value}};
      m_key1_rlast   = value;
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
    $display("gb_top (KSR, %0d rows): %0d reset cycles from unknown state", SPAD_ROWS, ResetCycles);
    repeat (ResetCycles) begin
      @(posedge clk);
      #(HalfPeriod / 2);
      check_in_reset;
    end

    // Release reset with idle masters and ready sinks
    @(negedge clk);
    rst_n = 1'b1;
    drive_inputs(1'b0);
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    m_ct_awready   = 1'b1;
    m_ct_wready    = 1'b1;
    m_ct_arready   = 1'b1;
    m_key0_arready = 1'b1;
    m_key1_arready = 1'b1;

    // Read ID and CONFIG from the first cycle after reset
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = IdAddr;
    for (cycle_index = 0; cycle_index < CheckCycles; cycle_index = cycle_index + 1) begin
      #(HalfPeriod / 2);
      check_ports;
      check_units;
      check_unit_inputs;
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
      $display("every port idle and irq low after every reset edge: ok");
    end else begin
      $display("%0d reset cycles with a port or irq active: FAIL", in_reset_wrong);
    end
    if (unknown == 0) begin
      $display("every control output known for %0d cycles after reset: ok", CheckCycles);
    end else begin
      $display("%0d unknown control values after reset: FAIL", unknown);
    end
    if (wrong == 0 && reads_done == Reads) begin
      $display("ID and CONFIG read from the first cycle after reset: ok");
    end else begin
      $display("%0d of %0d reads, %0d wrong: FAIL", reads_done, Reads, wrong);
    end
    $finish;
  end

endmodule
