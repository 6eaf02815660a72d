// ModDown combine checker
`include "gb_defs.vh"

// Every command reads its accumulator, a combine also the converted limb, and c only when used
bind gb_mdown gb_handshake_chk #(
    .CMD_W    (`GB_MDC_W),
    .ENTRIES  (8),
    .OUT_DEPTH(8),
    .CREDIT_W (4),
    .KINDS    (3),
    .SPAN_W   (9)
) u_gb_mdown_chk (
    .*,
    .cmd_tag(cmd_data[`GB_MDC_TAG]),
    .cmd_base({cmd_data[`GB_MDC_C_SLOT], cmd_data[`GB_MDC_CONV_SLOT], cmd_data[`GB_MDC_ACC_SLOT]}),
    .cmd_reads({cmd_data[`GB_MDC_USE_C], (cmd_data[`GB_MDC_OP] == `GB_MDOP_COMBINE), 1'b1}),
    .cmd_span(9'd1 << (cmd_data[`GB_MDC_LOGN] - 5'd8)),
    .credit_used(credit_used_reg)
);

// Every response but a late write (kind 0) is an operand
bind gb_mdown gb_quarter_chk #(
    .STAGES(`GB_MODMUL_LAT + 3)
) u_gb_mdown_quarter_chk (
    .*,
    .operand_rsp (spad_rd_rsp_valid && (rsp_kind != 2'd0)),
    .comp_active (comp_active_reg),
    .comp_quarter(comp_quarter_reg)
);
