// Key inner product checker
`include "gb_defs.vh"

// Every command reads x, key b and key a, and the two accumulators past the first digit
bind gb_kmac gb_handshake_chk #(
    .CMD_W    (`GB_KMC_W),
    .ENTRIES  (8),
    .OUT_DEPTH(4),
    .CREDIT_W (3),
    .KINDS    (5),
    .SPAN_W   (9)
) u_gb_kmac_chk (
    .*,
    .cmd_tag(cmd_data[`GB_KMC_TAG]),
    .cmd_base({
      cmd_data[`GB_KMC_ACC1_SLOT],
      cmd_data[`GB_KMC_ACC0_SLOT],
      cmd_data[`GB_KMC_KA_SLOT],
      cmd_data[`GB_KMC_KB_SLOT],
      cmd_data[`GB_KMC_X_SLOT]
    }),
    .cmd_reads({!cmd_data[`GB_KMC_FIRST], !cmd_data[`GB_KMC_FIRST], 3'b111}),
    .cmd_span(9'd1 << (cmd_data[`GB_KMC_LOGN] - 5'd8)),
    .credit_used(credit_used_reg)
);

// The x, key b and key a responses (kinds 2 to 4) are operands
bind gb_kmac gb_quarter_chk #(
    .STAGES(`GB_MODMUL_LAT + 2)
) u_gb_kmac_quarter_chk (
    .*,
    .operand_rsp (spad_rd_rsp_valid && (rsp_kind >= 3'd2)),
    .comp_active (comp_active_reg),
    .comp_quarter(comp_quarter_reg)
);
