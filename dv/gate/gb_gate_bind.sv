// Port checkers kept on the netlists
`include "gb_defs.vh"

// Bind the AXI4-Lite checker to the ports of gb_cmd, which a netlist keeps
bind gb_cmd gb_axil_chk #(
    .ADDR_W(`GB_LITE_ADDR_W),
    .DATA_W(`GB_LITE_DATA_W)
) u_gb_axil_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr(s_axil_awaddr),
    .awprot(s_axil_awprot),
    .wvalid(s_axil_wvalid),
    .wready(s_axil_wready),
    .wdata(s_axil_wdata),
    .wstrb(s_axil_wstrb),
    .bvalid(s_axil_bvalid),
    .bready(s_axil_bready),
    .bresp(s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr(s_axil_araddr),
    .arprot(s_axil_arprot),
    .rvalid(s_axil_rvalid),
    .rready(s_axil_rready),
    .rdata(s_axil_rdata),
    .rresp(s_axil_rresp)
);
