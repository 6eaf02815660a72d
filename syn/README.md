# Synthesis and layout

These files run the stock OpenROAD flow for ASAP7 on one unit at a time. You need the flow installed in `$FLOW_HOME` (default `/opt/orfs/flow`) with Yosys, OpenROAD and KLayout on the path. Every output goes to `build/syn/`.

| file | contents |
| --- | --- |
| `config.mk` | the one flow configuration; `GB_UNIT` selects the unit and `SPAD_ROWS` the scratchpad depth |
| `constraints.sdc` | the one set of constraints: 2,778 ps clock, minimum and maximum delays on every port |
| `sta.tcl` | slow-corner timing of a synthesized netlist after pre-placement buffering |
| `signoff.tcl` | routed timing at both corners, router DRC count and unrouted-net count |
| `hold_budget.tcl` | raises the buffer budget of timing repair for a form that sets `GB_HOLD_BUFFER_PERCENT_UNIT` in `config.mk` |
| `fakeram/` | maps from the RAM wrappers onto the platform's fakeram and fakeregfile macros |
| `syn.mk` | make targets, included by the top Makefile |
| `blocks.mk` | the blocks that each parent run links as timing models, read by `config.mk` and `syn.mk` |
| `abstract.tcl` | slow-corner timing model and LEF outline of a synthesized unit |
| `stub.py` | the wrapper that a parent reads in place of a block's source, instantiating the block's model |
| `report.py` | reads the synthesis, timing and sign-off reports into the figures of the Implementation chapter; fails on a missing report or an unparsed line |
| `ntt/` | the `syn-ntt-ctrl` target |

| target | what it does |
| --- | --- |
| `make synth-UNIT` | synthesizes `gb_UNIT` at full size with its blocks linked as models, times it at the slow corner and writes its own model; fails on negative slack. `synth-spad` takes its slack from the last `make synth` |
| `make syn-ntt-ctrl` | `synth-ntt_bfly`, `synth-ntt_sched` and `synth-ntt_lead` |
| `make synth` | `gb_top` of the KSR build with the 64 MiB scratchpad (`SPAD_ROWS` = 4,864) and every unit linked as its model (gb_spad as its bank groups and slices), with its ten worst paths and the worst slack between each pair of units |
| `make syn-table` | prints the synthesis rows of the units in `SYN_TABLE` from the reports |
| `make pnr-UNIT` | takes `gb_UNIT` through the whole flow with `SPAD_ROWS = 304` (4 MiB) and checks it at both corners |
| `make pnr` | runs `pnr-UNIT` for every unit and block of `PNR_UNITS`, the reduced ones at the sizes of `PNR_PARAMS_UNIT`, also after one fails, then prints a row for each and fails unless all signed off |
| `make pnr-cells-UNIT` | synthesizes `gb_UNIT` flat at its layout size and prints its cell count |
| `make pnr-table` | prints the layout rows of the units in `PNR_TABLE` (signed off, missed, failed before sign-off, not run or unreadable); fails on a missing report or an unparsed line |
| `make pnr-forms` | lists every RTL module with the layout forms whose elaborated hierarchy contains it; fails on an elaboration error |
| `make pnr-cts-UNIT` | takes `gb_UNIT` to clock tree synthesis without repair and reports the clock latency of its macro and register sinks and its worst hold path |
| `make equiv-UNIT` | proves `gb_UNIT` equivalent to the same unit at `EQUIV_REF`, with `EQUIV_PARAMS` and `EQUIV_BLACKBOX` |

The full design is far beyond 40,000 cells, so `make pnr` lays out the design unit by unit with a 4 MiB scratchpad, each unit whole, at a reduced size or as its blocks. `NUM_CORES` is 3 unless you set `SYN_CORES`. A parent run builds a missing block model and reuses one that exists in `build/syn/abstract/`, so run `make synth-BLOCK` again after changing a block. A model file is named last, so a run that stops leaves no partial model behind. See the Implementation chapter of the user guide for the figures.
