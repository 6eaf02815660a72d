# Synthesis parameter pairs

# Print each NAME VALUE pair of the flow's VERILOG_TOP_PARAMS line as NAME=VALUE, with a
# name given twice taking its later value, as the flow applies them
/^VERILOG_TOP_PARAMS:/ {
  found = 1
  for (i = 2; i < NF; i += 2) {
    if (!($i in value)) {
      order[++count] = $i
    }
    value[$i] = $(i + 1)
  }
}

END {
  if (!found) {
    exit 1
  }
  for (i = 1; i <= count; i++) {
    printf "%s=%s\n", order[i], value[order[i]]
  }
}
