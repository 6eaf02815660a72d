Implementation
==============

The block is implemented with the stock OpenROAD flow for ASAP7 at 360 MHz,
a clock period of 2,778 ps. One flow configuration (``syn/config.mk``) and one
set of constraints (``syn/constraints.sdc``) serve every unit, and the unit is
chosen by a make variable. The full design is far above 40,000 cells, so
layout runs unit by unit with the 4 MiB scratchpad (``SPAD_ROWS`` = 304),
while synthesis and timing run at full size.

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
``gb_kexp`` takes the Keccak files). ``gb_top`` is synthesized from the KS
file list.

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
     - 931,003
     - 138,391
     - 727.6
   * - ``gb_auto``
     - ``make synth-auto``
     - 384,840
     - 59,490
     - 900.9
   * - ``gb_seq``
     - ``make synth-seq``
     - 49,631
     - 10,453
     - -209.5

Most of the area of ``gb_param`` is its 492 register-file macros (about
117,000 µm²), 488 of them in the eight parameter slots. ``gb_dma`` and
``gb_auto`` hold their line buffers in flops (203,604 flops in ``gb_dma``),
because each buffer is built from slice RAMs of 2,048 bits, below the macro
threshold.

``gb_seq`` fails on 35 endpoints, all of them address bits of the DMA
command register in ``gb_seq_dma_gen``. The worst path runs from the digit
count of ``gb_seq_launch`` through the key-limb address sum (base plus limb
index times 4.5·N), 47 gates deep besides buffers.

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
- ``make synth-UNIT`` for ``gb_ntt``, ``gb_xpose``, ``gb_twid``,
  ``gb_bconv``, ``gb_kmac``, ``gb_mdown`` and ``gb_spad``.
- ``make synth-kexp`` to the end. It was stopped in ABC technology mapping
  after 25 minutes.
- The gate-level test of a synthesized netlist in Icarus Verilog.
