# Synthesis and layout

These files run the stock OpenROAD flow for ASAP7 on one unit at a time. You need the flow installed in `$FLOW_HOME` (default `/opt/orfs/flow`) with Yosys, OpenROAD and KLayout on the path. Every output goes to `build/syn/`.

| file | contents |
| --- | --- |
| `config.mk` | the one flow configuration; `GB_UNIT` selects the unit and `SPAD_ROWS` the scratchpad depth |
| `constraints.sdc` | the one set of constraints: 2,778 ps clock, minimum and maximum delays on every port |
| `sta.tcl` | slow-corner timing of a synthesized netlist after pre-placement buffering |
| `signoff.tcl` | routed timing at both corners, router DRC count and unrouted-net count |
| `fakeram/` | maps from the RAM wrappers onto the platform's fakeram and fakeregfile macros |
| `syn.mk` | make targets, included by the top Makefile |
| `ntt/` | timing models of the NTT blocks (`abstract.tcl`), which the `gb_twid` and `gb_ntt` runs link, and their targets |

| target | what it does |
| --- | --- |
| `make synth-UNIT` | synthesizes `gb_UNIT` at full size (`SYN_PARAMS` reduces its lane count) and times it at the slow corner; fails on negative slack |
| `make syn-ntt-ctrl` | `synth-ntt_bfly`, `synth-ntt_sched` and `synth-ntt_lead` |
| `make synth` | the same for `gb_top`, the full-size design |
| `make pnr-UNIT` | takes `gb_UNIT` through the whole flow with `SPAD_ROWS = 304` (4 MiB) and checks it at both corners |
| `make pnr` | runs `pnr-UNIT` for every unit in turn |

The full design is far beyond 40,000 cells, so `make pnr` lays out the design unit by unit with a 4 MiB scratchpad. `NUM_CORES` is 3 unless you set `SYN_CORES`. See the Implementation chapter of the user guide for the figures.
