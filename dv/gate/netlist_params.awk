# Netlist parameter declarations

# Copy the netlist and declare each NAME=VALUE of params after the header of module unit
{
  print
}

$0 ~ "^module " unit "\\(" {
  in_header = 1
}

in_header && /\);/ {
  count = split(params, pairs, " ")
  for (i = 1; i <= count; i++) {
    split(pairs[i], field, "=")
    printf "  parameter %s = %s;\n", field[1], field[2]
  }
  in_header = 0
  found = 1
}

END {
  if (!found) {
    exit 1
  }
}
