Implementation
==============

The block is implemented with the stock OpenROAD flow for ASAP7 at 360 MHz,
a clock period of 2,778 ps. One flow configuration (``syn/config.mk``) and one
set of constraints (``syn/constraints.sdc``) serve every unit, and the unit is
chosen by a make variable. The full design is far above 40,000 cells, so
layout runs unit by unit with the 4 MiB scratchpad (``SPAD_ROWS`` = 304).
Synthesis and timing run at full size where the machine allows, and otherwise
at a reduced lane count set through ``SYN_PARAMS``, which changes nothing but
the number of identical lanes.

Running the flow
----------------

You need the flow in ``$FLOW_HOME`` (``/opt/orfs/flow`` by default) with
Yosys, OpenROAD and KLayout on the path. Every output goes to ``build/syn/``.
The flow runs with three threads unless you set ``SYN_CORES``.

.. list-table::
   :header-rows: 1

   * - command
     - what it does
   * - ``make synth-UNIT``
     - synthesizes ``gb_UNIT`` at full size and times it at the slow corner
   * - ``make synth``
     - the same for ``gb_top``, the full-size design
   * - ``make pnr-UNIT``
     - takes ``gb_UNIT`` through placement, clock tree, routing and
       extraction, then checks it at both corners
   * - ``make pnr``
     - runs ``pnr-UNIT`` for every unit in turn

``UNIT`` is the unit name without its prefix: ``modmul``, ``cmd``, ``param``,
``dma``, ``auto``, ``ntt``, ``xpose``, ``twid``, ``bconv``, ``kmac``,
``mdown``, ``spad``, ``kexp`` or ``seq``. A unit is synthesized from the
common cells and the files whose names begin with its own name (``gb_param``
also takes ``gb_crc32``, ``gb_ntt`` takes ``gb_twid`` and ``gb_xpose``, and
``gb_kexp`` takes the Keccak files). ``gb_seq`` is synthesized with
``KSR`` = 1. ``gb_top`` is synthesized from the KS file list.

``synth-UNIT`` runs Yosys with the slang front end and the slow-corner
libraries. OpenROAD then buffers the high-fanout nets without placement
(``repair_design -pre_placement``), in place of the repair that the flow makes
after global placement, and reports the worst setup slack with ideal wires and
an ideal clock. The target fails on negative slack, and
the paths are in ``build/syn/gb_UNIT.sta.log``.

``pnr-UNIT`` ends with ``syn/signoff.tcl``, which reads the routed database
and its extracted parasitics and reports the worst setup and hold slack at
the slow (WC: SS, 0.63 V, 100 °C) and fast (BC: FF, 0.77 V, 25 °C) corners,
the router's DRC count and the number of signal nets without a routed wire.
The target fails if any count is above zero or any slack is negative. The
results are in ``build/syn/gb_UNIT.signoff.log``.

Constraints
-----------

Every data port carries separate minimum and maximum delays. The maximum
delays let the logic beyond a port take 30 % of the cycle, which leaves 70 %
for the logic between the port and the unit's own flops. The minimum delays
model a neighbouring flop at the fast corner.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - clock ``clk``
     - 2,778 ps
   * - input delay, maximum and minimum
     - 833.4 ps and 25 ps
   * - output delay, maximum and minimum
     - 833.4 ps and -15 ps
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 2 fF

There are no false paths or multicycle paths. The reset is synchronous and is
timed like any other input, because the pre-placement buffering in
``synth-UNIT`` and the placement repair in ``pnr-UNIT`` both buffer its net.

RAM macros
----------

The flow keeps an array in flops only up to 4,096 bits. For synthesis, which
defines ``SYNTHESIS``, the RAM wrappers ``gb_ram_1r1w`` and ``gb_ram_sp``
instantiate ``gb_ram_map_1r1w`` and ``gb_ram_map_sp`` from ``syn/fakeram/``.
These keep arrays up to 4,096 bits in flops and tile larger ones from the
platform's macros, choosing the macro by depth. Simulation and lint never see
the macros.

.. list-table::
   :header-rows: 1

   * - wrapper
     - depth
     - macro (words x bits)
   * - ``gb_ram_1r1w``
     - above 64
     - ``fakeregfile_128x64``
   * - ``gb_ram_1r1w``
     - 33 to 64
     - ``fakeregfile_64x64``
   * - ``gb_ram_1r1w``
     - up to 32
     - ``fakeregfile_32x46``
   * - ``gb_ram_sp``
     - above 64
     - ``fakeram7_256x256``
   * - ``gb_ram_sp``
     - up to 64
     - ``fakeram7_64x256``

Words are spread over rows of macros, and bits over columns. The row of the
last read is registered and selects the read data, so read data holds until
the next read, as in the wrappers. This relies on a macro keeping its output
while it is not read. A same-address read and write on a 1R1W macro must
return the old data, as the wrapper specifies. The fakeram libraries have a
single timing corner, which is used at both corners.

Results
-------

The slack is the worst setup slack at the slow corner.

.. list-table::
   :header-rows: 1

   * - unit
     - measured by
     - cells
     - area (µm²)
     - slack (ps)
   * - ``gb_modmul``
     - ``make synth-modmul``
     - 23,737
     - 2,962
     - 445.7
   * - ``gb_cmd``
     - ``make synth-cmd``
     - 28,542
     - 3,898
     - 369.3
   * - ``gb_param``
     - ``make synth-param``
     - 127,642
     - 130,444
     - 450.5
   * - ``gb_dma``
     - ``make synth-dma``
     - 191,130
     - 44,805
     - 725.6
   * - ``gb_auto``
     - ``make synth-auto``
     - 357,041
     - 54,287
     - 840.9
   * - ``gb_seq`` (KSR = 1), before the second accumulator pair was added
     - ``make synth-seq``
     - 70,059
     - 13,239
     - 633.2
   * - ``gb_kexp``, 4 of 24 lanes
     - ``make synth-kexp SYN_PARAMS="LANES 4"``
     - 166,042
     - 39,277
     - 699.3
   * - ``gb_spad``, one coefficient per bank
     - ``make synth-spad SYN_PARAMS="BANK_COEFS 1"``
     - 228,349
     - 552,159
     - -112.7
   * - ``gb_bconv``, 8 of 256 lanes
     - ``make synth-bconv SYN_PARAMS="LANES 8"``
     - 169,327
     - 21,734
     - -264.8
   * - ``gb_kmac``, 2 of 64 lanes
     - ``make synth-kmac SYN_PARAMS="LANES 2"``
     - 134,167
     - 17,270
     - -98.2
   * - ``gb_mdown``, 2 of 64 lanes
     - ``make synth-mdown SYN_PARAMS="LANES 2"``
     - 150,672
     - 19,395
     - -26.6
   * - ``gb_ntt_sched`` and ``gb_ntt_lead``
     - ``make syn-ntt-ctrl``
     -
     -
     - 1,059.8 and 1,163.8

Most of the area of ``gb_param`` is its 492 register-file macros (about
117,000 µm²), 488 of them in the eight parameter slots. ``gb_dma`` keeps its
line buffers in 64 register-file macros and has 45,829 flops, 36,864 of them
in four line registers. ``gb_auto``'s line buffer is 201 register-file macros,
and it has 19,767 flops.

The ``gb_bconv``, ``gb_kmac`` and ``gb_mdown`` runs above missed on paths from
a scratchpad read-response valid, which arrives 833 ps into the cycle and
selected every lane's operands ahead of the first multiplier stage in the
same cycle. Each unit now registers the selected operands first, one cycle
more latency at the same line rate, but the runs have not been repeated, so
their slack after the fix is not measured. ``gb_spad`` misses on the
combinational path from a request slot through the group decoder and the
arbiter to ``req_ready``. In ``gb_seq`` the key-limb address sum, which
missed by 210 ps, is now formed over two registered steps.

The reduced runs time every lane path, but the fanout of the shared control
to the full lane count is not timed.

``gb_modmul`` was taken through the whole flow with ``make pnr-modmul``.

.. list-table::
   :header-rows: 1

   * - item
     - result
   * - core area
     - 7,381 µm², 41 % utilization
   * - unrouted nets
     - 0
   * - router DRC violations
     - 0
   * - setup slack, WC and BC
     - 535.5 ps and 1,313.2 ps
   * - hold slack, WC and BC
     - 88.5 ps and 35.1 ps

Timing fixes
------------

Two paths in ``gb_param`` were fixed in the RTL without changing behaviour
at the ports.

``gb_crc32`` took one 512-bit beat per cycle as a chain of 512 single-bit
steps, which synthesized to 142 XOR gates in series (9.3 ns at the slow
corner). The same step is now found at elaboration as a matrix: a constant
function runs the bit-serial update on bit masks, and each output bit is one
balanced XOR tree over the data and CRC bits that feed it.

The Barrett constant check in ``gb_param_check`` formed 2^72 - mu·q and
compared it with q. Subtracting from a constant became a 75-bit borrow chain,
the worst path left after the CRC fix with 79 ps of slack and ideal wires,
too little to survive placement. The check now registers whether mu·q exceeds
2^72 and whether mu·q + q is at most 2^72, which gives the same result in the
same cycle.

Not yet run
-----------

- ``make synth`` (``gb_top`` at full size). ``gb_ntt`` alone holds 128
  butterflies, each with a Barrett multiplier of 23,737 cells, so the design
  is expected to exceed three million cells.
- ``make pnr`` for every unit other than ``gb_modmul``.
- ``make synth-ntt`` (``gb_ntt`` with ``gb_xpose`` and ``gb_twid``). Its lane
  count is not a parameter, so no reduced run exists, and only its two
  control modules were timed.
- Full-size runs of ``gb_bconv``, ``gb_kmac``, ``gb_mdown``, ``gb_spad`` and
  ``gb_kexp``, and reduced runs of ``gb_bconv``, ``gb_kmac``, ``gb_mdown``
  after their operand registers were added. ``gb_kexp`` at 24 lanes spends
  well over 40 minutes in ABC technology mapping.
- The gate-level test of a synthesized netlist in Icarus Verilog.
