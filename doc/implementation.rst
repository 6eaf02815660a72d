Implementation
==============

The block is implemented with the stock OpenROAD flow for ASAP7 at 360 MHz,
a clock period of 2,778 ps. One flow configuration (``syn/config.mk``) and one
set of constraints (``syn/constraints.sdc``) serve every unit, and the unit is
chosen by a make variable. The full design is far above 40,000 cells, so
layout runs unit by unit with the 4 MiB scratchpad (``SPAD_ROWS`` = 304).
Synthesis and timing run at full size and hierarchically. A block that
repeats many times, such as a lane group, is synthesized on its own and
written out as a slow-corner timing model, and its parent is synthesized with
every instance of the block linked as that model. ``gb_top`` is synthesized
the same way, with every unit linked as its model.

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
     - synthesizes ``gb_UNIT`` at full size, times it at the slow corner and
       writes its timing model
   * - ``make synth``
     - synthesizes ``gb_top`` of the KSR build with the 64 MiB scratchpad
       (``SPAD_ROWS`` = 4,864), every unit linked as its model, reports the
       worst path of each of 1,000 endpoints and lists the ten worst paths
       and the worst slack between each pair of units
   * - ``make syn-table``
     - prints the figures of the Results table from the reports in
       ``build/syn/``
   * - ``make pnr-UNIT``
     - takes ``gb_UNIT`` through placement, clock tree, routing and
       extraction, then checks it at both corners
   * - ``make pnr``
     - runs ``pnr-UNIT`` for every unit of ``PNR_UNITS``, also after one
       fails, then prints the layout rows (Layout) and fails unless every
       form signed off
   * - ``make pnr-table``
     - prints the rows of the layout table (Layout) from the sign-off logs,
       the revision files and the flow's logs, and fails on a missing or
       unparsed report
   * - ``make pnr-forms``
     - lists every module under ``rtl/`` with the layout forms whose
       hierarchy contains it (Layout)
   * - ``make pnr-cts-UNIT``
     - takes a form to clock tree synthesis without timing repair and
       reports its clock latencies and worst hold path (Layout, Macro clock
       skew)
   * - ``make equiv-UNIT``
     - proves ``gb_UNIT`` equivalent to the same unit at the commit
       ``EQUIV_REF`` (Layout)

``UNIT`` is the unit or block name without its prefix, for example
``modmul``, ``bconv``, ``kmac_group`` or ``spad_slice``. A unit is
synthesized from the common cells and the files whose names begin with its
own name (``gb_param`` also takes ``gb_crc32``, ``gb_ntt`` takes ``gb_twid``
and ``gb_xpose``, and ``gb_kexp`` and ``gb_kexp_lane`` take the Keccak and
sampler files). ``gb_cmd`` and ``gb_seq`` are synthesized with ``KSR`` = 1,
as the KSR build uses them. ``gb_top`` is synthesized from the KSR file list
and the KS list that it includes.

``synth-UNIT`` runs Yosys with the slang front end and the slow-corner
libraries. OpenROAD then buffers the high-fanout nets without placement
(``repair_design -pre_placement``), in place of the repair that the flow makes
after global placement, and reports the worst setup slack with ideal wires and
an ideal clock. The target fails on negative slack, and
the paths are in ``build/syn/gb_UNIT.sta.log``.

Timing models
-------------

After timing a unit, ``synth-UNIT`` reduces its netlist, with the ports
buffered as placement will buffer them, to a slow-corner timing model
(OpenSTA's ``write_timing_model``: setup and hold at every input, clock to
output at every output, and the combinational arcs from input to output)
and a LEF outline, both for a cell named ``gb_UNIT_model``. ``syn/stub.py``
then writes a wrapper module ``gb_UNIT`` with the block's parameters and
ports, which instantiates the model cell. The files are written to
``build/syn/abstract/``. A parent run reads the wrapper in place of the
block's source and links the model, so the paths inside the block are timed
in the block's own run and the paths between blocks, with the full fanout of
the parent, in the parent run. The model cell has its own name because a
parent passes parameters to the block, which a liberty cell cannot take and
OpenROAD rejects in a netlist. They stay on the wrapper, which synthesis
flattens.

.. list-table::
   :header-rows: 1

   * - parent
     - blocks linked as models
   * - ``gb_twid``
     - 173 ``gb_modmul``
   * - ``gb_xpose``
     - 3 ``gb_xpose_slice`` (12 bits of every coefficient)
   * - ``gb_ntt``
     - 128 ``gb_ntt_bfly``, ``gb_xpose``, ``gb_twid``
   * - ``gb_auto``
     - ``gb_auto_obuf`` (line buffer), ``gb_auto_lanes`` (lane network)
   * - ``gb_bconv``
     - 32 ``gb_bconv_mac_group`` (8 MAC lanes), 32 ``gb_bconv_reduce_group``
       (2 reducers), the ``gb_modmul`` of the constant generator
   * - ``gb_kmac_group``, ``gb_mdown_group``
     - 8 ``gb_modmul`` (4 lanes with two products)
   * - ``gb_kmac``
     - 16 ``gb_kmac_group``
   * - ``gb_mdown``
     - 16 ``gb_mdown_group``, the ``gb_modmul`` of the scale step
   * - ``gb_kexp``
     - 24 ``gb_kexp_lane``
   * - ``gb_spad``
     - 12 ``gb_spad_bank_group`` (8 banks of 4,864 rows), 32
       ``gb_spad_slice`` (one coefficient of every bank on the write and
       return paths)
   * - ``gb_top``
     - ``gb_cmd``, ``gb_param``, ``gb_seq``, ``gb_dma``, ``gb_auto``,
       ``gb_ntt``, ``gb_bconv``, ``gb_kmac``, ``gb_mdown``, ``gb_kexp``, and
       the 12 ``gb_spad_bank_group`` and 32 ``gb_spad_slice`` of ``gb_spad``

``gb_spad`` is the one unit that is not linked as a model. Its own logic
(the arbiter, the grant and return steering, about 18,000 cells) is
synthesized flat inside ``gb_top``, and only its bank groups and slices are
models. OpenSTA cannot time ``gb_spad`` alone in useful time because of its
239,878 port bits. Seeding the arrivals of the port delays had not finished
after 25 minutes on a loaded machine, with the time spent comparing tags,
because every constrained port bit gets a tag of its own. Writing a model
would then visit every endpoint once for each input bit. Inside ``gb_top``
these ports are nets, so the paths between the requesters and the scratchpad
are timed with their real arrivals and loads instead of port budgets.
``synth-spad`` therefore synthesizes the unit for its figures and takes its
worst slack from the last ``make synth``, and it fails if that report is
missing.

``gb_xpose`` and ``gb_auto`` are split into blocks as well, because their
flat runs need more memory than the shared machine can give one job (the
flat ``gb_xpose`` run was killed in its timing step at 11 GB). ``gb_xpose``
keeps the bank control and places three ``gb_xpose_slice`` blocks, each
with 12 bits of every coefficient: its banks, write registers and lane
permutations. The permutations move whole coefficients, so every slice takes
the same control and the split keeps the behaviour exactly. ``gb_auto``
links its line buffer and its lane network, which were already modules of
their own. A model is built with its block's default parameters, which is
what these parents pass.

A parent run builds the model of a block that has none and reuses a model
that exists, so you must run ``make synth-BLOCK`` again after changing a
block. A model file gets its name only after its wrapper is written, so a
run that stops leaves no model that a parent would take as complete, and
``make synth`` started again reuses every model already built. The models
of ``gb_cmd``, ``gb_seq`` and ``gb_spad_bank_group`` carry the scratchpad
depth in their file names (``gb_cmd.4864.lib``), and ``make synth`` builds
them at the depth of ``SYN_SPAD_ROWS`` (4,864 unless you set it). In the
synthesis report of a parent each model is one cell with its block's area
and no flip-flops, and ``make syn-table`` adds the cells, flip-flops and RAM
macros inside the models.

Constraints
-----------

Every data port carries separate minimum and maximum delays. The maximum
delays let the logic beyond a port take 30 % of the cycle, which leaves 70 %
for the logic between the port and the unit's own flops. Three ports of
``gb_seq_ctx`` have budgets of their own (Layout). The minimum delays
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

The port delays are taken relative to the clock pin of one register of the
unit (``-reference_pin``), not to the clock port. Before clock tree synthesis
that pin sees the ideal edge, so synthesis timing is unchanged. Once the
clock is propagated, the ports follow the tree's insertion delay at each
corner, as the flops of a neighbouring unit on the same tree would. Timed
against the ideal edge, every input of a routed unit misses hold by its whole
insertion delay. For ``gb_cmd`` (4,885 clock sinks) that is about 260 to
320 ps at the slow corner, and the hold repair reached its buffer limit
after 6,201 buffers with 3,595 endpoints still failing. The reference register
is an arbitrary one of the unit, so the model is exact only to within the
unit's own clock skew, about 50 ps at the fast and 60 ps at the slow corner
for ``gb_cmd``. A unit without registers keeps the clock port as its
reference.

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

Every unit in the table meets the 2,778 ps clock at the slow corner after
pre-placement buffering, with ideal wires and clock, and so does the
full-size ``gb_top``. The slack is the worst setup slack. The rows of
commit de1c067 come from one ``make synth``, which built each model with
``make model-UNIT`` (the synthesis, timing and model steps of
``synth-UNIT`` without its final slack check) and then ``gb_top``, and from
``make synth-spad`` after it. The 24 models took 2 hours 32 minutes, up to
six at a time on a shared machine, and ``gb_top`` 22 minutes, none above
2.2 GB. The rows of ``gb_ntt_sched``, ``gb_ntt_lead`` and the 304-row
bank group name an earlier commit, and their RTL has changed since only in
formatting.

The worst paths of ``gb_top`` run from the ``gb_ntt`` model into the
scratchpad slices (+209.5 ps), and the worst path inside ``gb_ntt`` has
+319.7 ps. These two pairs hold every one of the 1,000 worst endpoints,
down to +333.9 ps, so every other pair of units has more slack than that.
``make synth`` prints the ten worst paths and this pair table.

Runs before commit 30acb31 timed a unit without the port buffers that
``syn/sta.tcl`` now inserts ahead of the repair, which leaves a net driven by
an input port unbuffered. That changes only paths from an input port with a
large fanout. ``gb_auto_obuf`` showed -2,627.5 ps without them, from
``in_valid`` through its 207 loads on the unbuffered port, and +873.3 ps
with them (``make sta-auto_obuf`` on 30acb31).

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - measured by
     - cells
     - area (µm²)
     - flip-flops
     - RAM macros
     - slack (ps)
   * - ``gb_modmul``
     - full
     - ``make model-modmul`` on de1c067
     - 23,737
     - 2,962
     - 1,019
     - 0
     - 419.2
   * - ``gb_cmd``, ``KSR`` = 1
     - full, 4,864 rows
     - ``make model-cmd`` on de1c067
     - 28,569
     - 3,897
     - 4,666
     - 0
     - 263.7
   * - ``gb_param``
     - full
     - ``make model-param`` on de1c067
     - 126,102
     - 130,370
     - 3,877
     - 492
     - 517.1
   * - ``gb_seq``, ``KSR`` = 1
     - full, 4,864 rows
     - ``make model-seq`` on de1c067
     - 76,086
     - 14,004
     - 10,512
     - 16
     - 538.5
   * - ``gb_dma``
     - full
     - ``make model-dma`` on de1c067
     - 242,342
     - 51,942
     - 55,050
     - 64
     - 668.2
   * - ``gb_auto``
     - full, the ``gb_auto_obuf`` and ``gb_auto_lanes`` models
     - ``make model-auto`` on de1c067
     - 317,623
     - 58,853
     - 19,767
     - 201
     - 808.1
   * - ``gb_auto_obuf``
     - full
     - ``make model-auto_obuf`` on de1c067
     - 3,051
     - 16,970
     - 558
     - 201
     - 873.3
   * - ``gb_auto_lanes``
     - full, 256 lanes
     - ``make model-auto_lanes`` on de1c067
     - 311,638
     - 36,447
     - 18,595
     - 0
     - 836.5
   * - ``gb_ntt_bfly``
     - full
     - ``make model-ntt_bfly`` on de1c067
     - 25,113
     - 3,435
     - 2,046
     - 0
     - 899.4
   * - ``gb_ntt_sched``
     - full
     - ``make synth-ntt_sched`` on 1b2b863
     - 935
     - 110
     - 66
     - 0
     - 403.3
   * - ``gb_ntt_lead``
     - full
     - ``make synth-ntt_lead`` on 1b2b863
     - 17,456
     - 2,327
     - 3,008
     - 0
     - 555.1
   * - ``gb_xpose``
     - full, 3 ``gb_xpose_slice`` models
     - ``make model-xpose`` on de1c067
     - 670,403
     - 292,704
     - 18,461
     - 144
     - 1,164.1
   * - ``gb_xpose_slice``
     - full, 12 bits of every coefficient
     - ``make model-xpose_slice`` on de1c067
     - 223,315
     - 94,938
     - 6,144
     - 48
     - 653.9
   * - ``gb_twid``
     - full, 173 ``gb_modmul`` models
     - ``make model-twid`` on de1c067
     - 4,279,348
     - 540,614
     - 208,992
     - 0
     - 1,041.8
   * - ``gb_ntt``
     - full, 128 ``gb_ntt_bfly`` models and the ``gb_xpose`` and ``gb_twid`` models
     - ``make model-ntt`` on de1c067
     - 8,190,089
     - 1,283,782
     - 493,829
     - 144
     - 926.8
   * - ``gb_bconv_mac_group``
     - full, 8 MAC lanes
     - ``make model-bconv_mac_group`` on de1c067
     - 73,299
     - 8,981
     - 2,407
     - 0
     - 721.1
   * - ``gb_bconv_reduce_group``
     - full, 2 reducers
     - ``make model-bconv_reduce_group`` on de1c067
     - 27,231
     - 3,508
     - 1,033
     - 0
     - 856.3
   * - ``gb_bconv``
     - full, 64 group models and 1 ``gb_modmul`` model
     - ``make model-bconv`` on de1c067
     - 3,274,277
     - 427,558
     - 117,792
     - 204
     - 839.9
   * - ``gb_kmac_group``
     - full, 4 lanes, 8 ``gb_modmul`` models
     - ``make model-kmac_group`` on de1c067
     - 197,942
     - 24,824
     - 8,479
     - 0
     - 391.0
   * - ``gb_kmac``
     - full, 16 group models
     - ``make model-kmac`` on de1c067
     - 3,336,865
     - 491,769
     - 172,442
     - 816
     - 806.0
   * - ``gb_mdown_group``
     - full, 4 lanes, 8 ``gb_modmul`` models
     - ``make model-mdown_group`` on de1c067
     - 197,056
     - 24,806
     - 8,732
     - 0
     - 455.6
   * - ``gb_mdown``
     - full, 16 group models and 1 ``gb_modmul`` model
     - ``make model-mdown`` on de1c067
     - 3,336,611
     - 459,703
     - 178,331
     - 408
     - 800.2
   * - ``gb_kexp_lane``
     - full
     - ``make model-kexp_lane`` on de1c067
     - 32,660
     - 4,669
     - 4,407
     - 0
     - 710.5
   * - ``gb_kexp``
     - full, 24 lane models
     - ``make model-kexp`` on de1c067
     - 860,812
     - 161,570
     - 108,231
     - 144
     - 244.8
   * - ``gb_spad_bank_group``
     - full, 304 rows
     - ``make synth-spad_bank_group SYN_SPAD_ROWS=304`` on 624e141
     - 59,481
     - 227,732
     - 9,217
     - 80
     - 80.7
   * - ``gb_spad_bank_group``
     - full, 4,864 rows
     - ``make model-spad_bank_group`` on de1c067
     - 331,576
     - 2,125,380
     - 9,221
     - 760
     - 1,440.9
   * - ``gb_spad_slice``
     - full
     - ``make model-spad_slice`` on de1c067
     - 179,302
     - 18,813
     - 7,200
     - 0
     - 1,483.8
   * - ``gb_spad``
     - full, 4,864 rows, 12 bank group and 32 slice models
     - ``make synth-spad`` on de1c067, slack from ``make synth``
     - 9,737,160
     - 26,428,580
     - 341,478
     - 9,120
     - 209.5, on its paths inside ``gb_top``
   * - ``gb_top``, ``KSR`` = 1
     - full, 4,864 rows, every unit as its model and the logic of ``gb_spad`` flat
     - ``make synth`` on de1c067
     - 29,526,778
     - 29,541,306
     - 1,505,968
     - 11,609
     - 209.5

Most of the area of ``gb_param`` is its 492 register-file macros (about
117,000 µm²), 488 of them in the eight parameter slots. ``gb_dma`` keeps its
line buffers in 64 register-file macros and has 46,080 of its flops in five
line registers, two of them the capture registers of its write engine. ``gb_auto``'s line buffer is 201 register-file macros.

In the rows of the datapath units, ``gb_twid``, ``gb_spad`` and their blocks,
cells, flip-flops and RAM macros include those inside the linked models. The NTT engine was
timed the same way through models of its blocks, because ``gb_twid`` alone
holds 174 Barrett multipliers and the line width fixes the transpose buffer
at full size. The lane groups of ``gb_kmac`` and ``gb_mdown`` register
their results, so the path from the accumulator or pre-step quarter through
the sum and the reduction ends inside the group and meets the port budgets
(chapter on basis conversion, key inner product and ModDown, Synthesis).

Synthesis and timing fixes
--------------------------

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

Layout
------

``make pnr-UNIT`` takes one unit through synthesis, floorplan, placement,
clock tree synthesis, global and detailed routing and extraction with the
stock flow, using the configuration and constraints of synthesis and
``SPAD_ROWS`` = 304. Nothing is linked as a model, so every block is
flattened into the unit. The core is square and sized for 40 %
utilization, except that ``gb_dma_ct`` is sized for 12 %, because its
4,204 ports need 404 µm of die edge and its die at 40 % has 249 µm. A block
whose ports need more of the die edge than that is laid out inside a larger
form, or at a reduced width set by a parameter, never at a lower
utilization. RAM macros are placed by the flow's macro placer with a 2 µm
halo. ``make pnr`` runs ``pnr-UNIT`` for each unit in ``PNR_UNITS`` of
``syn/syn.mk`` in turn. A unit that fails does not stop the ones after it.
When every unit has run, the target prints one row for each form, as
``make pnr-table`` does, and fails if any row is not signed off or any
``pnr-UNIT`` failed.

Detailed routing of about 30,000 cells takes about 10 GB and an hour on the
machine used for these runs, and 60,000 cells take 18 GB, which that machine
cannot spare next to other work. Every run is therefore kept under about
35,000 cells. A larger unit is laid out at a reduced size set by its
parameters, or as its blocks where no parameter reduces it. A block is laid
out as its own top through the unit selection of ``syn/config.mk``
(``GB_UNIT`` and its source prefixes), so its ports take the port budgets of
the SDC in place of its neighbours inside the unit. ``make pnr-cells-UNIT``
synthesizes a unit flat at its layout size and prints its cell count, so
that you can check a reduced form before you lay it out. The layout forms
are listed below. The cell counts are those of ``make pnr-cells-UNIT`` on
commit 75e43e9, except where another target or commit is named.

.. list-table::
   :header-rows: 1

   * - unit
     - laid out as
     - size
     - cells in synthesis
   * - ``gb_modmul``, ``gb_ntt_bfly``, ``gb_ntt_sched``, ``gb_ntt_lead``
     - the unit
     - whole
     - 23,737 / 25,113 / 935 / 17,456 (``synth-modmul``, ``syn-ntt-ctrl``)
   * - ``gb_cmd``
     - the unit
     - whole, ``KSR`` = 1
     - 28,588 (``synth-cmd``)
   * - ``gb_param``
     - ``gb_param_ctrl``, ``gb_param_load`` (with ``gb_crc32``),
       ``gb_param_check``
     - whole
     - 3,540 / 13,149 / 32,583
   * - ``gb_param``
     - ``gb_param_store``
     - one slot (``SLOTS`` = 1), 61 RAM macros
     - 9,555 (72,299 and 488 RAM macros with eight slots)
   * - ``gb_seq``
     - ``gb_seq_ctx``, one of its two job contexts, with the launch,
       scoreboard, command generators, pass control and constant RAM
     - whole, ``KSR`` = 1, 304 rows
     - 37,759
   * - ``gb_dma``
     - ``gb_dma_key``, ``gb_dma_ct``
     - whole
     - 1,948 / 9,402
   * - ``gb_dma``
     - ``gb_dma_rd``
     - 128-bit beats (``BEAT_W`` = 128), a quarter of the line register
       and buffer, 4 RAM macros
     - 11,808 (``pnr-cells-dma_rd`` on e05194b)
   * - ``gb_dma``
     - ``gb_dma_spw``
     - 144-bit lines (``LINE_W`` = 144)
     - 2,330 (``pnr-cells-dma_spw`` on e05194b)
   * - ``gb_dma``
     - ``gb_dma_wr``
     - 128-bit beats (``BEAT_W`` = 128), a quarter of the capture
       registers, drain multiplexer and buffer, 4 RAM macros
     - 30,728 (``pnr-cells-dma_wr`` on 4a16010)
   * - ``gb_spad``
     - ``gb_spad_bank_group``
     - 304 rows, 14 coefficients per bank (``BANK_COEFS`` = 14), 32 RAM
       macros
     - 26,025 (``pnr-cells-spad_bank_group`` on 170fc0a)
   * - ``gb_spad``
     - ``gb_spad_slice``
     - one bank wide (``SLICE_W`` = 36)
     - 21,925
   * - ``gb_auto``
     - ``gb_auto_remap``
     - whole
     - 1,501
   * - ``gb_auto``
     - the unit, with ``gb_auto_remap``, ``gb_auto_obuf`` and
       ``gb_auto_lanes``
     - full control and buffer depth, every lane and stage, with 2-bit
       coefficients (``COEF_W`` = 2), 12 RAM macros
     - 25,846 (``pnr-cells-auto`` on edd9098)
   * - ``gb_auto``
     - ``gb_auto_lanes``
     - every lane and stage, with 4-bit coefficients (``COEF_W`` = 4)
     - 32,391 (``pnr-cells-auto_lanes`` on 4a16010)
   * - ``gb_xpose``
     - ``gb_xpose_slice``
     - one bit of every coefficient (``SLICE_W`` = 1), banks of 64 rows
       (``ROW_W`` = 6), 8 RAM macros
     - 18,874 (``pnr-cells-xpose_slice`` on bca6abf)
   * - ``gb_xpose``
     - the unit, with one ``gb_xpose_slice``
     - one bit of every coefficient (``COEF_W`` = 1, ``SLICE_W`` = 1),
       banks of 64 rows (``ROW_W`` = 6), 8 RAM macros, the bank control
       whole
     - 20,428 (``pnr-cells-xpose`` on fabdd0d)
   * - ``gb_twid``
     - ``gb_twid_pow``
     - two leaves (``LEAVES`` = 2, ``LEVELS`` = 1), one ``gb_modmul``
     - 21,599
   * - ``gb_kexp``
     - ``gb_kexp_lane``
     - whole
     - 32,660 (``synth-kexp_lane``)
   * - ``gb_bconv``
     - ``gb_bconv_reduce_group``
     - whole
     - 27,231
   * - ``gb_bconv``
     - ``gb_bconv_mac_group``
     - one output lane of every quarter (``OUT_LANES`` = 1, 4 MAC lanes)
     - 36,718 (``synth-bconv_mac_group SYN_PARAMS="OUT_LANES 1"``)
   * - ``gb_bconv``
     - the unit, with its command register, constant generator, source
       banks, read issuer, completion queues, one ``gb_bconv_mac_group``,
       one ``gb_bconv_reduce_group`` and the output buffer
     - 8 MAC lanes and two reducers on lines of 8 coefficients
       (``LANES`` = 8, ``LINE_COEFS`` = 8), with 2-bit coefficients
       (``COEF_W`` = 2), output buffer in flops
     - 9,065 (``pnr-cells-bconv`` on 3d6d895)
   * - ``gb_kmac``, ``gb_mdown``
     - ``gb_kmac_group``, ``gb_mdown_group``
     - one lane with its two ``gb_modmul`` (``LANES`` = 1)
     - 43,279 / 43,468
   * - ``gb_dma``
     - the unit, with its three ``gb_dma_rd``, ``gb_dma_wr``,
       ``gb_dma_spw``, ``gb_dma_ct`` and two ``gb_dma_key``
     - 8-bit beats (``BEAT_W`` = 8), line buffers of 16 beat pairs
       (``WORDS`` = 16, ``WORD_ADDR_W`` = 4) in flops, every queue,
       counter and arbiter at full size
     - 31,645 (``pnr-cells-dma`` on d9d0f13)

These parameters were added for this layout, each defaulting to the value
that the parent uses, so that the block behaves as before:

- ``SLOTS`` of ``gb_param_store`` defaults to ``GB_NUM_SLOTS`` (8).
- ``BEAT_W`` of ``gb_dma_wr`` defaults to the AXI data width (512). A line
  stays 18 beats and a buffer word two beats, so the counters, queues and
  credit of the engine are those of the full width.
- ``COEF_W`` of ``gb_auto_lanes`` defaults to ``GB_COEF_W`` (36). The
  network moves whole coefficients, so every lane, stage and swap control
  stays at the narrower width.
- ``BEAT_W`` of ``gb_dma_rd`` defaults to the AXI data width (512). A line
  stays 18 beats and a buffer word two beats, so the slice and line
  counters, the command and line queues and the buffer space behind RREADY
  are those of the full width.
- ``LINE_W`` of ``gb_dma_spw`` defaults to ``GB_LINE_W`` (9,216). Only the
  line data narrows. The slot, tag and response select, the round-robin
  grant and the completion queues keep their full width.
- ``COEF_W`` of ``gb_auto`` defaults to ``GB_COEF_W`` (36) and is passed to
  ``gb_auto_lanes``. It sets the width of the read and write data ports,
  the line buffer and the network. The command registers, line walker,
  remap, read requests, credit, delay line, tag queue and the buffer depth
  of 16 lines stay at full size. ``LINE_W`` of ``gb_auto_obuf`` defaults
  to ``GB_LINE_W``, and ``gb_auto`` passes 256 times its ``COEF_W``.
- ``COEF_W``, ``SLICE_W`` and ``ROW_W`` of ``gb_xpose`` default to
  ``GB_COEF_W`` (36), 12 and 4, the values of its former local parameters.
  ``COEF_W`` must be a multiple of ``SLICE_W``. Every slice sees the same
  bank control, so one slice one bit wide keeps every bank, the bank
  steering and the stage registers of the full unit. The line ports are
  ``ROW_W`` bits wide.
- ``COEF_W`` of ``gb_bconv`` defaults to ``GB_COEF_W`` (36) and is passed
  to ``gb_bconv_const``, ``gb_bconv_mac``, ``gb_bconv_reduce`` and
  ``gb_bconv_out``, and from them to ``gb_bconv_mac_group`` and
  ``gb_bconv_reduce_group``, which take the same parameter with the same
  default. It sets the width of the coefficients, primes, y constants and
  source factors. A sum is ``2*COEF_W + 4`` bits wide, the reducer constant
  ``COEF_W + 5`` and ``mu`` ``COEF_W + 1`` bits, as at full width. The
  ``gb_modmul`` of the constant generator stays at full width with its
  inputs zero-extended. The command, constant request and response, slots
  and tag keep their full width. ``ACC_W`` of ``gb_bconv_mac_group``
  defaults to ``GB_ACC_W`` (80), and ``gb_bconv_mac`` passes ``GB_ACC_W``
  less twice the narrowing of the coefficients.
- ``LINE_COEFS`` of ``gb_bconv`` defaults to ``GB_LINE_COEFS`` (256) and is
  passed to ``gb_bconv_mac`` and ``gb_bconv_out``. The read and write data
  ports are ``LINE_COEFS*COEF_W`` bits wide. A unit with fewer lanes than a
  line has coefficients takes the first ``LANES/4`` of every quarter and
  writes the others as zero.
- ``BEAT_W`` of ``gb_dma`` defaults to the AXI data width (512) and is
  passed to ``gb_dma_rd``, ``gb_dma_wr``, ``gb_dma_ct`` and both
  ``gb_dma_key``. The scratchpad lines narrow with it to 18 beats
  (``LINE_W`` of ``gb_dma_spw`` is 18 times ``BEAT_W``), so the burst, line
  and limb counts, the queues, the open-command limits and every arbiter
  are those of the full width. ``BEAT_W`` of ``gb_dma_ct`` and
  ``gb_dma_key`` defaults to the same width and narrows only their data
  registers, ports and write strobes. ``WORDS`` and ``WORD_ADDR_W`` of
  ``gb_dma`` default to 64 and 6 and are passed to the read and write
  engines, whose parameters of those names already existed.

The form of ``gb_spad_bank_group`` uses its existing ``BANK_COEFS``
parameter at the 304-row layout depth. Fourteen 36-bit coefficients fill two
256-bit macro columns, so each bank is two macro columns by two macro rows,
as at full size it is five columns by 19 rows of the same macro, and the
row select and read multiplexer of the 304-row scratchpad stay in the form.
Its 8,077 ports need 775 µm of die edge, and its die at 40 % has a
perimeter of 1,931 µm. The 64-row form of earlier runs needed 1,770 µm of
die edge against 1,658 µm.

``gb_auto`` is laid out whole at 2-bit coefficients in place of
``gb_auto_obuf`` alone, whose 18,502 ports did not fit the die edge. The
line buses from the buffer into the network stay inside the die, and the
buffer keeps its full depth of 16 lines on 12 ``fakeregfile_32x46``
macros, because any depth up to 32 takes the same macros. ``COEF_W`` = 3
gives 36,157 cells (``pnr-cells-auto``), above the size of a run.
``gb_dma_spw`` is a multiplexer whose ports grow with its cells, so it is
laid out at a narrow line, where its 2,330 cells have room for their ports
at 40 %.

Each parameter of a layout form is accepted only when
``make equiv-UNIT EQUIV_REF=<commit>`` proves the unit at its default
parameters equivalent to its RTL at the commit before the change. Yosys
reads each side twice with the slang front end. The first read names the
RAM wrappers (``gb_ram_1r1w``, ``gb_ram_sp``) and the modules of
``EQUIV_BLACKBOX`` as black boxes and lists every black-box instance with
its parameters. The second read keeps the hierarchy and empties every
black-box module in place, so each instance keeps its own port widths. The
side is then flattened, each black-box instance is cut into ports with
``expose -evert`` (its inputs become compared outputs, its outputs become
inputs that both sides share), and the FIFO memories are mapped to flops.
``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct`` and
``equiv_status -assert`` follow. The target stops before ``equiv_make`` when
a black-box instance exists on one side only or the two sides give it a
parameter with different values, and lists each as a ``Black-box mismatch``
line. A parameter that only one side names is not compared, because a form
adds parameters to children at their old values, so a new parameter of a
black-box child is checked only through its port widths. The script does
not check that a module of ``EQUIV_BLACKBOX`` is the same on both sides.
You must name only modules that are unchanged, or that were proven
equivalent on their own at the parameters that the unit passes them.
``EQUIV_PARAMS`` sets top parameters on both sides and ``EQUIV_GATE`` points
the gate side at another RTL folder (``rtl/`` unless set).

The script was checked with planted differences. Each control is a copy of
``rtl/`` with one deliberate change, proved against the unchanged RTL of
commit fb7e329 with ``EQUIV_GATE`` set to the copy. These are deliberate
test bugs in copies, not a switch of the product. The unchanged copy of
each unit is its positive control, and a control fails as expected when
``equiv_status -assert`` reports unproven cells that name the planted bit,
or when the black-box check reports a mismatch.

.. list-table::
   :header-rows: 1

   * - unit
     - planted difference
     - script of fb7e329
     - present script
   * - ``gb_auto_obuf``
     - none
     - proven
     - proven
   * - ``gb_auto_obuf``
     - bit 0 of the RAM write data, or of its write address, inverted
     - fails
     - fails
   * - ``gb_auto_obuf``
     - bit 0 of the RAM read data inverted on its way to ``out_data``
     - fails
     - fails
   * - ``gb_auto_obuf``
     - ``entry_free`` also gated by ``out_ready``
     - fails
     - fails
   * - ``gb_seq_const``
     - none
     - proven
     - proven
   * - ``gb_seq_const``
     - bit 508 of the write data of ``u_table`` (509 bits) inverted
     - **proven**
     - fails
   * - ``gb_seq_const``
     - bit 5 of the write address of ``u_table`` (6 bits) inverted
     - **proven**
     - fails
   * - ``gb_seq_const``
     - bit 0 of the write data of ``u_table``, bit 16 of the write data of
       ``u_galois``, or bit 508 or 16 of their read data, inverted
     - fails
     - fails
   * - ``gb_seq_const``
     - bit 508 of ``lookup_data`` tied to 0, bit 5 of the read address of
       ``u_table`` inverted
     - not run
     - fails
   * - ``gb_seq_const``
     - ``hdr_req`` left out of ``quiet``
     - fails
     - fails
   * - ``gb_dma_rd``
     - none
     - not run
     - proven
   * - ``gb_dma_rd``
     - bit 0 of the write data of bank 1 only, or of its read data on the
       way to the line register, inverted
     - not run
     - fails
   * - ``gb_dma_rd``
     - ``DEPTH`` of both banks 32 in place of 64, ``ADDR_W`` kept
     - not run
     - fails (mismatch)
   * - ``gb_dma_rd``
     - the last line of a limb at ``logn`` 13 is 30 in place of 31
     - not run
     - no result, stopped after 24 minutes in ``equiv_induct``
   * - ``gb_auto``, with ``gb_auto_lanes`` and ``gb_auto_obuf`` as black
       boxes
     - none, then ``DEPTH`` of ``u_obuf`` 8 in place of 16
     - not run
     - proven, then fails (mismatch)
   * - ``gb_twid_pow``, with ``gb_modmul`` as a black box
     - none, then bit 0 of ``in_q`` of every ``gb_modmul`` inverted,
       ``in_a`` and ``in_b`` swapped, bit 0 of ``out_pow`` inverted, or
       ``out_tag`` taken one stage early
     - not run
     - proven, then fails on each

The script of fb7e329 named the RAM wrappers to read_slang as black boxes
and flattened at once. Such a module takes the port widths of its first
instance, and the ports of every other instance are cut or padded to them.
In ``gb_seq_const`` the 52-bit ``u_keys`` came first, so only 52 of the 509
write data bits and 3 of the 6 address bits of ``u_table`` were compared.
It did not compare black-box parameters either. Within the widths of the
first instance it compared the inputs of a black box and the logic behind
its outputs, as the rows above show. Three controls of ``gb_xpose_slice``
were stopped without a result, so ``gb_ram_sp`` has no control.

The first read of the present script was run on the units of the earlier
proofs at their present RTL and reference commits. It found no black-box
mismatch, and it resized ports only in ``gb_seq_ctx``, whose proof is
therefore run again. The proofs at the defaults are these:

.. list-table::
   :header-rows: 1

   * - unit
     - reference commit
     - black boxes besides the RAM wrappers
     - script
     - result
   * - ``gb_dma_spw``, ``gb_dma_rd``
     - f1fb9cc
     - none
     - fb7e329, no port resized
     - proven
   * - ``gb_auto``
     - f1fb9cc
     - ``gb_auto_lanes``, unchanged
     - fb7e329, no port resized
     - proven
   * - ``gb_auto_obuf``
     - f1fb9cc
     - none
     - fb7e329, no port resized
     - proven
   * - ``gb_xpose``
     - f1fb9cc
     - ``gb_xpose_slice``, unchanged
     - fb7e329, no port resized
     - proven
   * - ``gb_dma_wr``, ``gb_auto_lanes`` (on 4a16010)
     - bca6abf
     - none
     - present
     - not decided. The earlier proof passed with a script whose RAM
       black boxes may have left the read data undriven on both sides, and
       the runs with the present script had not finished
   * - ``gb_seq_ctx`` (on 14568c9, named footprints)
     - 51e905b
     - none
     - present
     - proven
   * - ``gb_bconv_mac_group``, ``gb_bconv_reduce_group``
     - fb7e329
     - none
     - fb7e329
     - proven
   * - ``gb_bconv``
     - fb7e329
     - the two groups (proven above) and ``gb_modmul``, unchanged
     - fb7e329 and present
     - proven
   * - ``gb_dma_ct``, ``gb_dma_key``
     - fb7e329
     - none
     - fb7e329
     - proven
   * - ``gb_dma``
     - fb7e329
     - ``gb_dma_rd``, ``gb_dma_wr``, ``gb_dma_spw``, unchanged
     - fb7e329 and present
     - proven

The earlier proofs of the named footprints of ``gb_seq_ctx`` at
``KSR`` = 1 with 304 and 4,864 rows used the script of fb7e329 and were not
run again.

``gb_xpose_slice`` keeps its banks in flops when a bank holds at most
4,096 bits, which at one bit of every coefficient and 16 rows would add
about 16,000 flops that the full-size slice does not have. Banks of 64
rows are placed on the same ``fakeram7_64x256`` macro as at full size,
whose 16 rows use only part of it. ``BEAT_W`` = 64 would put the buffer of
``gb_dma_wr`` in flops for the same reason, so its form keeps 128-bit
beats.

Four forms are above 35,000 cells, because nothing smaller keeps them whole.
No parameter splits a job context of ``gb_seq``, one output lane per quarter
is the smallest ``gb_bconv_mac_group``, and one lane with its two
``gb_modmul`` is the smallest ``gb_kmac_group`` and ``gb_mdown_group``.
They are laid out last. The logic of ``gb_seq`` outside its two contexts
(the region registers and the request pickers) is not laid out.

Three ports of ``gb_seq_ctx`` take their maximum delays from the logic of
``gb_seq`` that they meet, in place of the 30 %, because ``free_lines`` is
formed from the region registers of ``gb_seq`` and ``alloc_lines`` and
``alloc_grains`` end on them. Up to commit c422b7f the region plan was made
from ``free_lines`` in the same cycle, so the path from ``free_lines`` to
``alloc_lines`` had no register in the block. On c422b7f that path missed
setup by 37.5 ps at the slow corner in layout (``pnr-seq_ctx``), so the plan
is now made from a register of the free space, and ``free_lines`` reaches
only that register and the comparison that holds the request while the
space changes (Sequencer, Buffer plan). ``parent_budgets`` in
``syn/constraints.sdc`` holds them by design and port, so synthesis timing,
layout and sign-off of that design all apply them, and the minimum delays stay
those of every port.

.. list-table::
   :header-rows: 1

   * - port
     - logic beyond the port
     - delay
     - maximum delay
   * - ``free_lines`` (input)
     - region registers of ``gb_seq``, add, compares and multiplexer
     - 853.7 ps after the edge
     - 990 ps
   * - ``alloc_lines`` (output)
     - compare and multiplexer of ``gb_seq`` to ``alloc_base`` (503.2 ps),
       then the block's own path from ``alloc_base`` to ``base_reg``
       (123.9 ps with setup)
     - 627.1 ps before the edge
     - 740 ps
   * - ``alloc_grains`` (output)
     - load enable of ``region_grains_reg`` in ``gb_seq``
     - 77.7 ps before the edge
     - 140 ps

The delays were measured once, outside the make targets, at the slow corner
with ideal wires, on a cut of the region logic of ``gb_seq`` with its
registers (529 cells at 304 rows and 707 at 4,864) and, for the path from
``alloc_base``, on the synthesized netlist of the form, each synthesized by
the flow and timed with OpenSTA, taking the worse size and context. Each
budget adds 10 % for the wires of that logic and 50 ps for the wire between
the block and ``gb_seq``, rounded up to 10 ps. The 10 % covers the 5.8 % by
which the first layout of ``gb_seq_ctx`` was slower from ``free_lines`` to
``alloc_grains`` than a cut of its own logic with ideal wires (1,177.0 ps
routed, 1,112.5 ps ideal).

``alloc_req`` also depends on ``free_lines`` and comes back as
``alloc_grant`` through one gate of ``gb_seq`` with a registered operand.
It keeps the 30 % budget of 833.4 ps, which covers that gate and the block's
own path from ``alloc_grant`` to its registers (421.1 ps with setup at ideal
wires) with the same margins. The block's paths from ``alloc_base`` and
``alloc_grant`` are timed against the 30 % input budgets in the layout, so
the share that they really have is checked only through the budgets of
``alloc_lines`` and ``alloc_req`` above, and whole only by ``synth-seq`` with
ideal wires.

``SYN_PARAMS`` sets other top parameters, as it does for ``synth-UNIT``,
for example ``make pnr-kmac_group SYN_PARAMS="LANES 2"``. The run writes
the commit and the parameters that it was started with to
``build/syn/gb_UNIT.pnr.revision``. A run that stopped resumes from the last
step that the flow finished when you start it again. If the parameters
differ from those of the earlier run, the unit's layout is removed first.

``pnr-UNIT`` ends with ``syn/signoff.tcl``, which reads the routed database
and its extracted parasitics and reports the worst setup and hold slack at
the slow (WC: SS, 0.63 V, 100 °C) and fast (BC: FF, 0.77 V, 25 °C) corners,
the router's DRC count and the number of signal nets without a routed wire.
The target fails if any count is above zero or any slack is negative. The
results are in ``build/syn/gb_UNIT.signoff.log``. ``make pnr-table``
prints the rows of the table below for the units in ``PNR_TABLE`` (every unit
of ``PNR_UNITS`` unless you set it) from the sign-off logs, the revision
files and the flow's final metrics, and fails on a missing report or a
sign-off line that it cannot parse. Its cell count is of the placed standard
cells with the tap cells and without the fill cells.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - commit
     - unrouted nets
     - router DRC
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - utilization
     - core area (µm²)
     - cells
   * - ``gb_modmul``
     - whole
     - earlier revision
     - 0
     - 0
     - +535.5 / +1,313.2
     - +88.5 / +35.1
     - 41 %
     - 7,381
     - not recorded
   * - ``gb_ntt_bfly``
     - whole
     - 8c177e6
     - 0
     - 0
     - +841.7 / +1,876.7
     - +13.5 / +13.4
     - 41 %
     - 8,552
     - 26,040
   * - ``gb_ntt_sched``
     - whole
     - 697e3ee
     - 0
     - 0
     - +341.0 / +758.5
     - +63.9 / +42.4
     - 44 %
     - 268
     - 1,118
   * - ``gb_ntt_lead``
     - whole
     - 8c177e6
     - 0
     - 0
     - +205.3 / +645.8
     - +59.1 / +39.6
     - 41 %
     - 5,781
     - 17,533
   * - ``gb_cmd``
     - whole, ``KSR`` = 0
     - 8c177e6
     - 0
     - 0
     - +66.9 / +610.0
     - +40.9 / +25.3
     - 43 %
     - 9,781
     - 30,974
   * - ``gb_auto_remap``
     - whole
     - de1c067
     - 0
     - 0
     - +861.7 / +991.8
     - +46.0 / +42.1
     - 44 %
     - 505
     - 1,737
   * - ``gb_dma_key``
     - whole
     - de1c067
     - 0
     - 0
     - +716.3 / +932.5
     - +62.3 / +44.2
     - 52 %
     - 822
     - 3,323
   * - ``gb_param_ctrl``
     - whole
     - e243af0
     - 0
     - 0
     - +801.1 / +974.2
     - +44.1 / +33.6
     - 44 %
     - 1,161
     - 4,247
   * - ``gb_param_load``
     - whole
     - e243af0
     - 0
     - 0
     - +978.2 / +1,051.8
     - +57.0 / +35.3
     - 42 %
     - 4,822
     - 15,102
   * - ``gb_dma_ct``
     - whole, 12 % utilization
     - e243af0
     - 0
     - 0
     - +792.5 / +967.9
     - +62.5 / +31.4
     - 17 %
     - 11,328
     - 17,038
   * - ``gb_xpose_slice``
     - ``SLICE_W`` = 1, ``ROW_W`` = 6
     - 3e64dc0
     - 0
     - 0
     - +373.3 / +742.2
     - +34.7 / +19.2
     - 41 %
     - 35,772
     - 26,003
   * - ``gb_param_check``
     - whole
     - 3e64dc0
     - 0
     - 0
     - +48.9 / +804.3
     - +61.1 / +16.9
     - 41 %
     - 12,939
     - 34,884
   * - ``gb_dma_wr``
     - ``BEAT_W`` = 128
     - 3e64dc0
     - 0
     - 0
     - +935.0 / +1,013.9
     - +60.6 / +36.3
     - 43 %
     - 13,198
     - 35,452
   * - ``gb_cmd``
     - whole, ``KSR`` = 1
     - 3e64dc0
     - 0
     - 0
     - +135.7 / +603.7
     - +48.8 / +33.6
     - 43 %
     - 9,723
     - 30,815
   * - ``gb_twid_pow``
     - ``LEAVES`` = 2, ``LEVELS`` = 1
     - 3e64dc0
     - 0
     - 0
     - +1,034.6 / +1,834.7
     - +51.4 / +31.3
     - 41 %
     - 7,033
     - 22,711
   * - ``gb_bconv_reduce_group``
     - whole
     - 3e64dc0
     - 0
     - 0
     - +774.6 / +1,846.8
     - +30.0 / +27.0
     - 41 %
     - 8,742
     - 28,309
   * - ``gb_spad_slice``
     - ``SLICE_W`` = 36
     - 3e64dc0
     - 0
     - 0
     - +1,191.9 / +1,544.1
     - +69.0 / +42.9
     - 41 %
     - 5,732
     - 22,578
   * - ``gb_seq_ctx``
     - ``KSR`` = 1, 304 rows
     - 580be87
     - 0
     - 0
     - +153.6 / +728.6
     - +52.5 / +29.4
     - 43 %
     - 17,618
     - 42,770
   * - ``gb_dma_spw``
     - ``LINE_W`` = 144
     - be19c78
     - 0
     - 0
     - +938.0 / +1,030.0
     - +80.6 / +51.4
     - 48 %
     - 796
     - 3,179
   * - ``gb_dma_rd``
     - ``BEAT_W`` = 128
     - be19c78
     - 0
     - 0
     - +1,235.2 / +1,616.0
     - +56.6 / +32.7
     - 45 %
     - 7,069
     - 16,096
   * - ``gb_kexp_lane``
     - whole
     - e2122f6
     - 0
     - 0
     - +651.7 / +899.5
     - +56.5 / +36.7
     - 43 %
     - 11,629
     - 35,749
   * - ``gb_auto``
     - ``COEF_W`` = 2
     - fb7e329
     - 0
     - 0
     - +822.5 / +973.2
     - +46.6 / +28.2
     - 43 %
     - 10,543
     - 29,562
   * - ``gb_xpose``
     - ``COEF_W`` = 1, ``SLICE_W`` = 1, ``ROW_W`` = 6
     - fb7e329
     - 0
     - 0
     - +741.3 / +1,356.7
     - +69.0 / +34.2
     - 41 %
     - 36,172
     - 26,982
   * - ``gb_dma``
     - ``BEAT_W`` = 8, ``WORDS`` = 16, ``WORD_ADDR_W`` = 4
     - ca0f148
     - 0
     - 0
     - +689.7 / +900.0
     - +52.0 / +33.7
     - 42 %
     - 11,334
     - 32,882

Each row was measured by ``make pnr-UNIT`` of its unit on the commit named.
The ``gb_modmul`` run was made on an earlier revision whose reports were not
kept, so its cell count is missing. The RTL of ``gb_ntt_bfly``,
``gb_ntt_sched`` and ``gb_ntt_lead`` has changed since their runs only in
formatting. The ``gb_cmd`` row with ``KSR`` = 0 predates the record arbiter,
DRAIN and S_CONS changes of ``gb_cmd``. The row with ``KSR`` = 1 was laid
out on the RTL of this revision.

The ``gb_xpose_slice`` row was placed on 1b765bb, whose RTL and placement
settings are those of 3e64dc0, and taken from clock tree synthesis to
sign-off on 3e64dc0. Its first routing on 8633ce8, after hold repair to
0 ps, missed hold by 13.6 ps (WC) and 14.9 ps (BC) at the address pins of
a ``fakeram7_64x256`` macro fed from the input port ``bank_addr``. The
macros there get their clock about 115 ps after the reference register, and
detailed routing moved the slack of those paths below the repaired 0 ps.
``syn/config.mk`` therefore sets ``HOLD_SLACK_MARGIN`` to 30 ps, so that the
repair after clock tree synthesis and after global routing leaves a margin
for detailed routing. The rows from ``gb_dma_ct`` on were laid out with that
margin, the earlier rows without it.

The ``gb_dma_ct`` row is its run on the RTL with the image cancel. Its first
run on that RTL stopped in clock tree synthesis, where hold repair reached
the flow's limit of 20 % of the instances in buffers (2,754) at +14.8 ps,
short of the 30 ps margin. ``make pnr-cts-dma_ct`` showed the cause. The
port reference is the first register of the netlist, which changes with the
RTL, and it is now one of the earliest clock sinks (231.9 ps at the slow
corner, against 229.7 to 328.1 ps for all sinks). The read data registers
that ``m_ct_rdata`` feeds sit along the edge of the die, which is sized for
12 % utilization, and their leaf clock buffers hang on wires of up to 55 ps.
The worst hold path before repair, from ``m_ct_rdata[7]`` to its register,
misses by 6.2 ps (WC) and 32.0 ps (BC) with a skew of 92 ps, and 406
endpoints miss hold. A buffer every 50 µm of clock wire (``CTS_BUF_DISTANCE``
= 50, a trial of ``pnr-cts-dma_ct``) left -26.2 ps at BC, so the tree was
kept. Instead ``syn/config.mk`` gives hold repair of this form a budget of
40 % of the instances (``syn/hold_budget.tcl``, after clock tree synthesis
and global routing). The run inserted 3,271 hold buffers and reached the
margin.

The ``gb_seq_ctx`` row is its fifth run, on the RTL of 729949f, whose plan
is made from a register of the free space. Its worst path at the slow corner
runs from ``level_reg`` to ``alloc_lines``. The fourth run, on c422b7f,
routed with 0 DRC and hold met (+49.4 / +25.3 ps) but missed setup by
37.5 ps at the slow corner (+527.6 ps at the fast one) on the path from
``free_lines`` to ``alloc_lines``, with the plan made in the same cycle as
the free space. Its RTL had changed since the sign-off on 7f6d867
(+13.5 / +542.5 ps) in the resident-c0 choice (51e905b) and the request
hold (c422b7f). The third run was the first with the budgets of
its allocation ports given above. On 3e64dc0, with 30 % budgets on every
port, it routed with 0 DRC and hold met but missed setup by 65.8 ps at the
slow corner (+569.6 ps at the fast one) on the path from ``free_lines`` to
``alloc_grains``, which has no register in the block and so carried both
833.4 ps budgets. On 87bc043 it signed off with ``alloc_lines`` at 690 ps
(setup +37.7 / +537.2 ps), but that budget counted the block's own path
from ``alloc_base`` as 77.7 ps in place of 123.9 ps, so the run was set
aside and repeated at 740 ps. Its worst path runs from ``free_lines`` to
``alloc_lines``.


The other forms have not been signed off:

.. list-table::
   :header-rows: 1

   * - form
     - state
   * - ``gb_param_store``, ``SLOTS`` = 1
     - Three runs, each stopped in clock tree synthesis with hold missed at
       the write data pins of its RAM macros, which its input ports feed
       directly in this form. The cause is the clock skew of its macro
       clock tree, given under Macro clock skew below. On de1c067 hold
       repair reached its buffer limit after 4,125 buffers with -229 ps left
       (1,494 endpoints, -298 ps before repair). On 40d0b5c, with one clock
       tree for the macros and flops, detailed placement found no site for a
       clock buffer, and on 1b765bb, with that tree at 30 % utilization,
       hold was -335 ps before repair and detailed placement failed after
       4,178 hold buffers.
   * - ``gb_bconv``, ``LANES`` = 8, ``COEF_W`` = 2, ``LINE_COEFS`` = 8
     - not run
   * - ``gb_dma``, ``BEAT_W`` = 8, ``WORDS`` = 16
     - not run
   * - ``gb_spad_bank_group``, ``BANK_COEFS`` = 14
     - Not run. It replaces the 64-row form, which had two runs: on 42aa378
       at 40 % pin placement found no slot for every port, and on 7f6d867 at
       34 % detailed placement found no site for 54 repair buffers.
   * - ``gb_bconv_mac_group``, ``gb_kmac_group``, ``gb_mdown_group``,
       ``gb_auto_lanes``
     - not run
   * - the lanes of ``gb_twid``, the logic of ``gb_seq`` outside its
       contexts
     - no layout form (Too large to route here)

The ``gb_auto`` form replaces the form of ``gb_auto_obuf`` alone, which
had three runs: on 87bc043 at 40 % utilization the macro placer found no
legal spot for its 201 macros, on 42aa378 at 20 % pin placement found no
slot for every one of its 18,502 ports, and on 7f6d867 at 10 % detailed
placement found no site for 5 repair buffers. The first run of the
``gb_xpose`` form on fb7e329 was stopped by the kernel for lack of memory in
detailed routing at 15.8 GB, beside other work, so it gave no result. The
row above is its second run, resumed at detailed routing, with the other
jobs on the machine marked to be stopped first when memory runs out.

``gb_dma_rd`` had two runs before its 128-bit form: on 3e64dc0 at 40 %
utilization pin placement found no slot for every one of its 9,932 ports,
and on 5036ac2 at 16 % global routing ended with 860 overflows beside its
16 RAM macros. ``gb_dma_spw`` stopped at pin placement on 40d0b5c, where
its 37,031 port pins needed 3,555 µm of die edge.

Layout forms of each module
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-forms`` elaborates each form of ``PNR_UNITS`` with Yosys
(``read_slang``, as the flow's synthesis reads it) from the sources, top
parameters, include folders and macro libraries of its layout run, and lists
every module of ``rtl/units``, ``rtl/common`` and ``gb_top`` with the forms
whose hierarchy contains it. The RAM maps and the checkers are not listed.
The target fails if a form does not elaborate or if a top parameter of
``PNR_PARAMS_UNIT`` is not a parameter of the form's top, because slang
ignores such a parameter and the form would be elaborated at full size. The
check is made by the flow configuration for every run, so that
``make synth-UNIT``, ``make pnr-cells-UNIT`` and ``make pnr-UNIT`` stop at
once with the name of the unknown parameter as well. The table below is its
output on commit 9c77b9e. ``make pnr-table`` shows which of those forms
signed off.

.. list-table::
   :header-rows: 1

   * - module
     - forms
   * - ``gb_auto``
     - ``gb_auto``
   * - ``gb_auto_lanes``
     - ``gb_auto``, ``gb_auto_lanes``
   * - ``gb_auto_obuf``
     - ``gb_auto``
   * - ``gb_auto_remap``
     - ``gb_auto_remap``, ``gb_auto``
   * - ``gb_bconv``
     - ``gb_bconv``
   * - ``gb_bconv_const``
     - ``gb_bconv``
   * - ``gb_bconv_mac``
     - ``gb_bconv``
   * - ``gb_bconv_mac_group``
     - ``gb_bconv_mac_group``, ``gb_bconv``
   * - ``gb_bconv_out``
     - ``gb_bconv``
   * - ``gb_bconv_reduce``
     - ``gb_bconv``
   * - ``gb_bconv_reduce_group``
     - ``gb_bconv_reduce_group``, ``gb_bconv``
   * - ``gb_cmd``
     - ``gb_cmd``
   * - ``gb_cmd_queue``
     - ``gb_cmd``
   * - ``gb_cmd_stat``
     - ``gb_cmd``
   * - ``gb_crc32``
     - ``gb_param_load``
   * - ``gb_dma``
     - ``gb_dma``
   * - ``gb_dma_bgen``
     - ``gb_dma_rd``, ``gb_dma_wr``, ``gb_dma``
   * - ``gb_dma_ct``
     - ``gb_dma_ct``, ``gb_dma``
   * - ``gb_dma_key``
     - ``gb_dma_key``, ``gb_dma``
   * - ``gb_dma_rd``
     - ``gb_dma_rd``, ``gb_dma``
   * - ``gb_dma_rr``
     - ``gb_dma_ct``, ``gb_dma_spw``, ``gb_dma``
   * - ``gb_dma_spw``
     - ``gb_dma_spw``, ``gb_dma``
   * - ``gb_dma_wr``
     - ``gb_dma_wr``, ``gb_dma``
   * - ``gb_fifo``
     - ``gb_dma_ct``, ``gb_dma_spw``, ``gb_dma_rd``, ``gb_auto``, ``gb_dma_wr``, ``gb_bconv``, ``gb_dma``
   * - ``gb_keccak_perm``
     - ``gb_kexp_lane``
   * - ``gb_keccak_round``
     - ``gb_kexp_lane``
   * - ``gb_kexp``
     - none
   * - ``gb_kexp_lane``
     - ``gb_kexp_lane``
   * - ``gb_kexp_rr``
     - none
   * - ``gb_kexp_sampler``
     - ``gb_kexp_lane``
   * - ``gb_kmac``
     - none
   * - ``gb_kmac_group``
     - ``gb_kmac_group``
   * - ``gb_mdown``
     - none
   * - ``gb_mdown_group``
     - ``gb_mdown_group``
   * - ``gb_modmul``
     - ``gb_modmul``, ``gb_ntt_bfly``, ``gb_twid_pow``, ``gb_param_check``, ``gb_kmac_group``, ``gb_mdown_group``, ``gb_bconv``
   * - ``gb_ntt``
     - none
   * - ``gb_ntt_bfly``
     - ``gb_ntt_bfly``
   * - ``gb_ntt_ctx``
     - none
   * - ``gb_ntt_exp``
     - ``gb_ntt_sched``, ``gb_ntt_lead``
   * - ``gb_ntt_lead``
     - ``gb_ntt_lead``
   * - ``gb_ntt_sched``
     - ``gb_ntt_sched``
   * - ``gb_param``
     - none
   * - ``gb_param_check``
     - ``gb_param_check``
   * - ``gb_param_ctrl``
     - ``gb_param_ctrl``
   * - ``gb_param_load``
     - ``gb_param_load``
   * - ``gb_param_store``
     - ``gb_param_store``
   * - ``gb_ram_1r1w``
     - ``gb_param_store``, ``gb_param_check``, ``gb_seq_ctx``, ``gb_dma_rd``, ``gb_auto``, ``gb_dma_wr``, ``gb_bconv``, ``gb_dma``
   * - ``gb_ram_sp``
     - ``gb_spad_bank_group``, ``gb_xpose_slice``, ``gb_xpose``
   * - ``gb_seq``
     - none
   * - ``gb_seq_auto_gen``
     - ``gb_seq_ctx``
   * - ``gb_seq_bconv_gen``
     - ``gb_seq_ctx``
   * - ``gb_seq_board``
     - ``gb_seq_ctx``
   * - ``gb_seq_const``
     - ``gb_seq_ctx``
   * - ``gb_seq_ctx``
     - ``gb_seq_ctx``
   * - ``gb_seq_dma_gen``
     - ``gb_seq_ctx``
   * - ``gb_seq_kexp_gen``
     - ``gb_seq_ctx``
   * - ``gb_seq_kmac_gen``
     - ``gb_seq_ctx``
   * - ``gb_seq_launch``
     - ``gb_seq_ctx``
   * - ``gb_seq_mdown_gen``
     - ``gb_seq_ctx``
   * - ``gb_seq_ntt_gen``
     - ``gb_seq_ctx``
   * - ``gb_seq_overlap``
     - ``gb_seq_ctx``
   * - ``gb_seq_pass``
     - ``gb_seq_ctx``
   * - ``gb_seq_pick``
     - none
   * - ``gb_seq_walk``
     - ``gb_seq_ctx``
   * - ``gb_spad``
     - none
   * - ``gb_spad_arb``
     - none
   * - ``gb_spad_bank_group``
     - ``gb_spad_bank_group``
   * - ``gb_spad_group``
     - none
   * - ``gb_spad_row``
     - none
   * - ``gb_spad_slice``
     - ``gb_spad_slice``
   * - ``gb_top``
     - none
   * - ``gb_twid``
     - none
   * - ``gb_twid_pow``
     - ``gb_twid_pow``
   * - ``gb_xpose``
     - ``gb_xpose``
   * - ``gb_xpose_slice``
     - ``gb_xpose_slice``, ``gb_xpose``

Every module is inside a signed-off form except these. ``gb_top``,
``gb_kexp``, ``gb_kmac``, ``gb_mdown``, ``gb_ntt``, ``gb_param``,
``gb_seq``, ``gb_spad`` and ``gb_twid`` have no form of their own logic,
and ``gb_kexp_rr``, ``gb_ntt_ctx``, ``gb_seq_pick``, ``gb_spad_arb``,
``gb_spad_group`` and ``gb_spad_row`` are instantiated only by those
parents. ``gb_bconv`` with ``gb_bconv_const``, ``gb_bconv_mac``,
``gb_bconv_out`` and ``gb_bconv_reduce`` are in a form that has not been
laid out. ``gb_dma`` signed off in its form on ca0f148. ``gb_bconv_mac_group``, ``gb_kmac_group``,
``gb_mdown_group``, ``gb_param_store`` and ``gb_spad_bank_group`` are only
in forms that have not signed off. ``gb_seq_ctx`` and the modules of its
form signed off on 580be87, after the run of this table. ``gb_top`` has
no logic of its own, only the instances of its units and constant ties.

``gb_bconv_reduce_group`` and ``gb_dma_key`` gained parameters for the
forms of their parents after their layouts, each proven equivalent at its
defaults (above), so their rows stand. ``gb_dma_ct``, ``gb_param_ctrl`` and
``gb_param_load`` were laid out again on the RTL with the image cancel.

Macro clock skew
~~~~~~~~~~~~~~~~

``make pnr-cts-UNIT`` takes a form to clock tree synthesis without timing
repair and writes ``build/syn/gb_UNIT.clock.log`` with the clock latency of
its macro and register sinks, the distance of every clock buffer that drives
a macro from its sinks, and the worst hold path of each corner with both
clock paths. ``PNR_CTS_VARS`` passes flow variables for a trial. The figures
below are from that target on commit 534ddc3 and later, whose RTL and
layout settings for these forms are those of 107f494. Latencies are the
earliest over both corners.

The stock flow builds one clock tree for the RAM macros and another for the
registers, and inserts delay at the root of the faster one so that both
have the same estimated insertion delay. It estimates that delay before
detailed placement. In ``gb_param_store`` the 61 macros with their 2 µm
halos take 63 % of the core and are placed in blocks with no standard cell
rows between them (1,000,049 of 2,739,480 sites remain after the rows are
cut), so detailed placement moves the clock buffers that clock tree
synthesis put beside the macros to the edge of each block.

.. list-table::
   :header-rows: 1

   * - ``gb_param_store``, ``SLOTS`` = 1
     - stock flow
     - ``MACRO_PLACE_HALO`` = 2 4
   * - register sinks (544), min / median / max
     - 231.9 / 241.1 / 245.8 ps
     - 249.2 / 306.5 / 323.1 ps
   * - macro sinks (61), min / median / max
     - 199.5 / 342.6 / 550.5 ps
     - 253.1 / 312.1 / 434.5 ps
   * - macro clock buffers (32), distance from their sinks, mean / max
     - 38.1 / 99.1 µm (14.5 / 21.2 µm before detailed placement)
     - 17.4 / 23.4 µm
   * - worst hold before repair, WC / BC
     - -213.8 / -297.9 ps
     - -179.0 / -177.9 ps
   * - endpoints that miss hold
     - 1,494
     - 1,062

In the stock flow the worst hold path runs from the input port
``wr_keydir_data`` through its input buffer to the write data pin of a
``fakeregfile_32x46`` macro of the key directory. At the fast corner the
port delay is launched from the reference register ``bconv_half_reg``,
whose clock arrives 241.7 ps after the edge, and the macro's ``wclk`` sees
the edge at 575.5 ps, 228.8 ps of it on the wire from its clock buffer. That
buffer drives the four clock pins (100 fF) of two macros from 99 µm away.
The library hold time is 50 ps, so the slack is -297.9 ps. The skew is
real, not an effect of the port reference, because the flops of the parent
that drive these pins hang on its register tree in the same way.

With ``MACRO_PLACE_HALO`` = 2 4 the macros are 8 µm apart vertically, so
rows remain between them and every macro clock buffer stays within 24 µm of
its sinks. The worst hold path then loses 155.9 ps on the wire to a clock
buffer 139 µm from the buffer that drives it, which the macro tree leaves
unbuffered, and its macros still spread over 181 ps against 74 ps for the
registers. Neither a distance between clock buffers (20 or 30 µm), three
clustering levels, eight macros per cluster, branching buffers nor one tree
for macros and registers (-512.7 ps at BC) reduced the skew in trials of
clock tree synthesis on the same placement. Hold repair to 30 ps closes the
-178 ps with 12,442 buffers, 60 % more cells than the whole form, and
detailed placement then finds no site for 443 of them. These trials ran
OpenROAD's ``clock_tree_synthesis`` and ``repair_timing`` by hand on the
placed databases of those two runs, not through a make target.

``gb_xpose_slice`` has the same two trees on a smaller scale. Its port
reference is the clock pin of one of its eight ``fakeram7_64x256`` macros
(the first clock pin that the SDC finds), its macro sinks spread from 169.4
to 315.0 ps against 221.6 to 249.9 ps for its registers, and its one macro
clock buffer sits 34.9 µm from its sinks. Before repair it misses hold by
21.9 ps at the fast corner on 200 endpoints, which repair fixes. Its routed
miss of 14.9 ps on 8633ce8 fits this macro skew of up to 150 ps together
with the move of about 15 ps in detailed routing, which the 30 ps margin now
covers, but the database of that run was not kept, so its clock paths could
not be read. The skew of ``gb_xpose_slice`` is a sixth of that of
``gb_param_store``, because its macro clock buffer stays near its sinks.

Too large to route here
~~~~~~~~~~~~~~~~~~~~~~~

The units and blocks below are not laid out whole. They are covered by the
forms in the table of layout forms, except for the lanes of ``gb_twid``,
which have no form. The cell counts are those of synthesis at full size
(Results), with the blocks inside linked models counted in.

.. list-table::
   :header-rows: 1

   * - unit or block
     - cells in synthesis
     - layout
   * - ``gb_dma_wr``
     - 112,259 flat (``pnr-cells-dma_wr`` before ``BEAT_W`` was added)
     - 128-bit beats (``BEAT_W`` = 128), because its two 9,216-bit capture
       registers and the drain multiplexer scale with the beat width and
       not with the buffer depth
   * - ``gb_auto``
     - 357,041
     - the unit with 2-bit coefficients, and ``gb_auto_lanes`` with 4-bit
       coefficients
   * - ``gb_xpose``
     - 486,755
     - the unit with its bank control around one slice one bit wide, and
       ``gb_xpose_slice`` one bit wide
   * - ``gb_twid``
     - 157,360 with each of its 174 ``gb_modmul`` counted as one cell,
       about 4.3 million flattened
     - ``gb_twid_pow`` with two leaves (``LEAVES`` = 2, ``LEVELS`` = 1,
       21,599 cells) and ``gb_modmul``. The lanes have no form
   * - ``gb_param`` (eight slots)
     - 126,102
     - its blocks
   * - ``gb_seq`` (``KSR`` = 1)
     - 74,965
     - one job context
   * - ``gb_dma``
     - 242,342
     - the unit at 8-bit beats with 16-word buffers, and its blocks,
       ``gb_dma_wr`` and ``gb_dma_rd`` with 128-bit beats and
       ``gb_dma_spw`` with 144-bit lines
   * - ``gb_kexp`` (24 lanes)
     - 860,812
     - ``gb_kexp_lane``
   * - ``gb_bconv`` (256 MAC lanes, 64 reducers)
     - 3,274,277
     - the unit at 8 lanes of 2-bit coefficients on lines of 8
       coefficients, and its groups, the MAC group at one output lane per
       quarter
   * - ``gb_kmac``, ``gb_mdown`` (16 groups of 4 lanes)
     - 3,336,865 / 3,336,611
     - one group at one lane
   * - ``gb_ntt`` (128 butterflies, ``gb_xpose``, ``gb_twid``)
     - about 8 million flattened
     - ``gb_ntt_bfly``, ``gb_ntt_sched`` and ``gb_ntt_lead``
   * - ``gb_spad`` (12 bank groups, 32 slices, 304 rows)
     - about 6.5 million flattened from its blocks (59,481 per bank group,
       179,302 per slice)
     - a bank group of 14 coefficients per bank and a slice one bank wide
   * - ``gb_top``
     - the sum of the above
     - its units as above

The lanes of ``gb_twid`` are its 128 ``gb_modmul``, which are laid out as
``gb_modmul``, and the logic that feeds them: the seed table of four
contexts (18,432 flops), the pick of each lane's seed by context and shift,
and the pick register (4,608 flops). A form for that logic would need it
moved into a block of its own with a parameter for the bits of every
coefficient that it holds, as ``gb_xpose_slice`` does for the transpose
buffer. The seed write select and the context and shift selects are the
same for every bit, so the split would keep the behaviour exactly. Counting
its flops and 2:1 multiplexers gives about 2,400 cells per coefficient bit,
so a slice of 12 bits would be near 29,000 cells. That count is an
estimate, and the block has not been written or synthesized.
``gb_twid`` whole at 2-bit coefficients, every lane kept, is 28,183 cells
(``pnr-cells-twid``), so a coefficient width parameter gives the lanes a
form too, once it is proven equivalent at its default.

The other parents have no form of their own logic, for these reasons. The
figures of own logic are from the flow's synthesis with the blocks kept as
black boxes (``make pnr-cells-UNIT`` with ``SYNTH_BLACKBOXES`` naming them,
read from its ``synth_stat.txt``, because OpenSTA cannot read the netlist
with black boxes and the target then stops).

- ``gb_ntt``: its own logic is 7,221 cells, but its 18,646 port bits need
  about 1,790 µm of die edge against 203 µm. At one bit per coefficient the
  whole unit is still 189,146 cells, because the butterflies add q back
  after each difference and keep the upper operand bits live. A form would
  need its butterflies, scheduler, leader, transpose buffer and twiddle
  generator as hard macros of their own layouts, with the own logic and
  ``gb_ntt_ctx`` between them.
- ``gb_kexp``: its own logic holds its buffers on 144 RAM macros and is
  about 76,800 cells in a synthesis with the 24 lanes as hard macros of
  their layout, so even such a form is above the size of a run.
- ``gb_spad``: its own logic is 17,666 cells, but the smallest bank group
  and slice that it can hold bring it to about 88,000 (an estimate from the
  slice form). A form would need the decoders, arbiter, grant steering and
  response route moved into a block of their own, which would have 531
  ports.
- ``gb_param``: its own logic is 1,311 cells, but its blocks sum to 60,138,
  and any form holding ``gb_param_store`` keeps its macro clock skew. The
  queue image addresses and first-failure select would fit in the form of
  ``gb_param_ctrl`` if moved there.
- ``gb_seq``: a form with its two contexts as hard macros of the
  ``gb_seq_ctx`` layout needs both instances to be the same macro, but they
  differ in ``CTX``, which sets the context bit of every tag they issue.
- ``gb_kmac``, ``gb_mdown``: a coefficient width parameter passed into the
  groups gives forms of 16 lanes at 2-bit coefficients, but it is not yet
  proven equivalent at its default, so it is not in the RTL.

Gate-level simulation
---------------------

``make gate-UNIT`` simulates the netlist that ``make synth-UNIT`` wrote
(``build/syn/results/asap7/gb_UNIT/synth/1_2_yosys.v``, the netlist that the
timing run reads) with the platform's cell models, the five RVT files and
``empty.v`` of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``. It exists for
``gb_modmul`` and ``gb_cmd``, and ``make gate`` runs both. Run
``make synth-UNIT`` first, and give ``make gate-UNIT`` the same
``SYN_SPAD_ROWS`` and ``SYN_PARAMS``, because the netlist does not record its
parameters. The target asks the flow which top parameters these settings
give the unit, with a name that ``SYN_PARAMS`` repeats taking its later
value, and passes them to both testbenches. By default the ``gb_cmd``
netlist has ``KSR`` = 1 and ``SPAD_ROWS`` = 4,864, and the testbenches
expect the CONFIG value that the register table gives for them
(``0x13000001``). If the settings differ from those of the synthesis run,
the CONFIG check fails.
The target fails if the netlist is missing or older than any RTL file of the
unit, or if a cell model or a simulator is missing.

Verilator takes the flip-flop ``DFFHQx4_ASAP7_75t_R`` from
``dv/gate/asap7_dff.v`` in place of the platform's sequential cell file. That
model updates with a nonblocking assignment. Verilator runs the platform's
table primitive with blocking updates, and in the ``gb_seq`` netlist some
flops then took the new value of another flop on the same edge. A netlist
that uses any other sequential cell fails to build in Verilator. Icarus keeps
the platform's models.

Two checks run on each netlist:

- The unit's own testbench (``tb_modmul.cpp`` or ``tb_cmd.cpp``) is built
  in Verilator against the netlist and runs from random initial state.
  ``tb_cmd.cpp`` takes ``KSR`` and ``SPAD_ROWS`` as the macros
  ``GB_TB_KSR`` and ``GB_TB_SPAD_ROWS``, which default to the RTL's
  defaults in ``make test-cmd``. Neither testbench reads internal signals.
  The bound checkers (``gb_modmul_chk``, ``gb_cmd_chk`` and ``gb_axil_chk``)
  cannot bind to a flattened netlist and are left out, so their assertions
  do not run at gate level.
- Icarus Verilog starts the netlist with every flop and every input other
  than ``clk`` and ``rst_n`` unknown and holds ``rst_n`` low for 16 cycles.
  After every reset edge the AXI4-Lite slave of ``gb_cmd`` must refuse
  transfers and ``irq`` must be low. In each of the next 16 cycles
  (``gb_modmul``) or 12 cycles (``gb_cmd``) the testbench checks that every
  control output is 0 or 1. These are ``out_valid`` of
  ``gb_modmul``, and the AXI4-Lite valids and readies, ``irq``, the request
  valids, ``cpl_ready`` and ``cycle`` of ``gb_cmd``. From the first cycle
  after reset the testbench also sends four products to ``gb_modmul`` and
  reads ID and CONFIG from ``gb_cmd``. Expected products were computed with
  Python integers, and the register values come from the register table.

Verilator simulates two states, so the first check cannot show an unknown
value. The second check runs in four states but covers only the reset and the
first transfers after it.

.. list-table::
   :header-rows: 1

   * - check
     - ``gb_modmul``
     - ``gb_cmd``
   * - netlist
     - 23,737 cells, 1,019 flops
     - 28,569 cells, 4,666 flops, ``KSR`` = 1
   * - unit testbench in Verilator
     - 24 of 24 cases pass
     - 10,682 checks pass, 903 status records
   * - Icarus from unknown state
     - control outputs known, four products correct
     - slave idle and ``irq`` low in reset, control outputs known, ID and
       CONFIG correct
   * - build and run time, two threads on a loaded machine
     - 3.5 minutes
     - 5 minutes

The table gives ``make gate-modmul`` and ``make gate-cmd`` on commit
80fde5a, with netlists synthesized by ``make synth-modmul`` and
``make synth-cmd`` with the default settings from the same RTL. No mismatch
between the RTL and the netlists was found. Given ``SYN_PARAMS="KSR 0"``
with the ``KSR`` = 1 netlist, ``gate-cmd`` reports the CONFIG mismatch
(``0x13000001`` read, ``0x13000000`` expected). In runs on earlier
commits, with ``rst_n`` held high on a copy of the Icarus testbench, the
check reported unknown control outputs in
both units, and with a wrong expected value it reported the mismatch.

Top level with unit netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole ``gb_top`` (millions of cells) cannot be simulated as a netlist on
the project's machines. ``make gate-top`` is the nearest check that can: it
builds the KSR top level exactly as ``test-top-ksr`` does (``SPAD_ROWS`` =
304, the same harness, memory models and C++ model), with the synthesized
netlists of the control units ``gb_cmd``, ``gb_seq`` and ``gb_param`` in
place of their RTL. Every other unit stays RTL. ``GATE_TOP_UNITS`` names the
units to replace (all three by default).

Run ``make gate-top-synth`` first. It calls ``make synth-UNIT`` for each unit
with ``SYN_SPAD_ROWS=304`` and writes the results under
``build/gate/top/syn``, so the full-size netlists of ``make gate-UNIT`` stay
where they are. The flow synthesizes ``gb_cmd`` and ``gb_seq`` with
``KSR = 1``. ``gb_param`` has no parameters. As with ``gate-UNIT``, the target fails if a netlist is missing or
older than the RTL of its unit, or if a tool or cell model is missing.

The netlist is adapted to the top level in four ways:

- A copy of each netlist declares the parameters that ``gb_top`` passes
  (``KSR``, ``SPAD_ROWS`` and, for ``gb_seq``, ``ONE_LIMB_RINGS``) with the
  synthesized values. Nothing in the netlist reads them. The CONFIG read of
  the Icarus check below confirms ``KSR`` and ``SPAD_ROWS`` of the ``gb_cmd``
  netlist.
- The RAM macros of the netlists (16 ``fakeregfile_64x64`` in ``gb_seq``,
  and 393 ``fakeregfile_128x64``, 96 ``fakeregfile_32x46`` and 3
  ``fakeregfile_64x64`` in ``gb_param``) use the models in ``dv/gate``, which
  behave like the RTL of the RAM wrappers: data one cycle after a read, the
  output held on other cycles, old data on a read and a write to one
  address, and a write mask. Their pin names and bus widths are those of the
  macros' LEF and liberty files. The platform's own Verilog models are not
  used, because those of the register files have other pins than their LEF
  and OR the write data into the word.
- In Verilator the flip-flops use the model of Gate-level simulation above.
- The bound checkers of the units (``gb_cmd_chk``, ``gb_cov_cmd``,
  ``gb_seq_chk``, ``gb_cov_seq``, ``gb_cov_launch``, ``gb_param_chk``,
  ``gb_cov_param``) and ``gb_perf_chk``, which reads registers inside
  ``gb_seq``, are left out. ``gb_axil_chk``
  reads only ports of ``gb_cmd``, so it is bound again to the netlist
  (``dv/gate/gb_gate_bind.sv``). The checkers of the RTL units, such as the
  AXI checkers of ``gb_dma``, stay in.

``make gate-top-sim`` builds this design in Verilator from random initial
state and runs the tests of ``GATE_TOP_TESTS`` (``top_ks``, ``top_rot``,
``top_mem_error`` and ``top_abort``), each compared bit-exactly with the C++
model. ``make gate-top-reset`` compiles the same design in Icarus, holds
``rst_n`` low for 16 cycles with every other input unknown and checks that
every port refuses transfers and ``irq`` is low after every reset edge, as the
Interface chapter (Clock and reset) states. In each of the next 16 cycles it
checks that these are 0 or 1: the valids, readies and ``irq`` of the ports,
the control outputs of ``gb_cmd``, ``gb_seq`` and ``gb_param`` inside the top
level, and the readies and done valids that the datapath units return to
``gb_seq``. It also reads ID and CONFIG from the first cycle after reset and
compares them with the register table (``0x534B4247`` and ``0x01300001``).
``make gate-top`` runs both.

.. list-table::
   :header-rows: 1

   * - check
     - result
   * - netlists, ``make gate-top-synth`` at 304 rows on commit 140df8a
     - ``gb_cmd`` 28,604 cells, 4,666 flops, slack +402.0 ps; ``gb_seq``
       74,949 cells and 16 RAM macros, 10,384 flops, slack +634.7 ps
   * - Icarus from unknown state, both netlists (``gate-top-reset``)
     - every port idle and ``irq`` low in reset, control outputs known for
       16 cycles, ID and CONFIG correct, in 3 minutes 40 seconds and 1.4 GB
   * - ``gb_cmd`` netlist again after the fix of its lost DESC_ERROR record
       (commit 444ccb7, 28,588 cells, slack +345.0 ps), ``gb_seq`` as RTL,
       Icarus from unknown state (``gate-top-reset GATE_TOP_UNITS=cmd``)
     - the same three checks pass. ``gb_seq`` has not been synthesized on
       this revision.
   * - Icarus with ``rst_n`` held high on a copy of the testbench, ``gb_cmd``
       netlist
     - the port, ``gb_cmd`` and datapath handshake signals are reported
       unknown, so the check can fail
   * - Verilator top-level tests with the ``gb_cmd`` netlist of commit
       140df8a and ``gb_seq`` as RTL (``gate-top-sim GATE_TOP_UNITS=cmd``,
       ``TOP_SEED=1``)
     - ``top_ks``, ``top_mem_error``, ``top_abort`` and ``top_rot`` pass
       bit-exactly (210,841 cycles at about 1,000 cycles per second). The
       build was finished by running ``make`` in its Verilator folder after
       the out-of-memory handler had killed Verilator while it compiled.
   * - Verilator top-level tests with the ``gb_cmd`` netlist of
       this revision (28,606 cells) and ``gb_seq`` as RTL
       (``gate-top-sim GATE_TOP_UNITS=cmd``)
     - ``top_ks``, ``top_mem_error``, ``top_abort`` and ``top_rot`` pass
       bit-exactly
   * - Icarus from unknown state with the ``gb_cmd`` and ``gb_seq``
       (74,870 cells) netlists of this revision (``gate-top-reset``)
     - the same three checks pass
   * - Verilator top-level tests with the ``gb_cmd`` and ``gb_seq``
       netlists on commit 03f83ac (``gate-top-sim``)
     - ``top_ks`` and ``top_mem_error`` failed: every KS job ended at once
       with TOO_LARGE. The cause was the platform's flip-flop model in
       Verilator (Gate-level simulation), fixed in commit ecbd30e.
   * - netlists of ``make gate-top-synth GATE_TOP_UNITS="cmd seq param"`` at
       304 rows, RTL of commit 03f83ac
     - ``gb_cmd`` 28,606 cells, 4,666 flops, slack +429.7 ps; ``gb_seq``
       74,886 cells and 16 RAM macros, 10,386 flops, slack +600.7 ps;
       ``gb_param`` 126,102 cells and 492 RAM macros, 3,877 flops, slack
       +517.1 ps
   * - side-by-side replay, which is not a make target: the ports of the RTL
       ``gb_seq`` were recorded in every cycle of a test of ``test-top-ksr``
       (RTL of commit 03f83ac), the inputs drove the ``gb_seq`` netlist, and
       its outputs were compared with the record, each data field only while
       its valid was set
     - ``top_ks`` (20,198 cycles) in Icarus: no mismatch. ``top_ks`` and
       ``top_mem_error`` in Verilator with the platform's flip-flop: first
       mismatch 1 to 12 cycles after the first job's header arrived,
       depending on the initial state, after which the netlist rejected the
       job. Verilator with the flip-flop of ``dv/gate``: no mismatch in
       ``top_ks`` with every flop starting at 0, at 1 or random, nor in
       ``top_mem_error`` (14,085 cycles), ``top_rot`` (154,003 cycles) and
       ``top_abort`` (22,019 cycles).
   * - Icarus from unknown state with the three netlists
       (``gate-top-reset GATE_TOP_UNITS="cmd seq param"``, commit 03f83ac)
     - the same three checks pass, in 5 minutes and 2.8 GB
   * - netlists of ``make gate-top-synth`` on commit 6c4c9df, which has the
       ``gb_seq`` RTL of use case 6 and the flip-flop model
     - ``gb_cmd`` 28,606 cells, slack +429.7 ps; ``gb_seq`` 75,253 cells
       and 16 RAM macros, 10,402 flops, slack +547.3 ps; ``gb_param``
       126,102 cells and 492 RAM macros, slack +517.1 ps
   * - Icarus from unknown state with these netlists (``gate-top-reset``)
     - the same three checks pass
   * - Verilator top-level tests with these netlists (``gate-top-sim``)
     - ``top_ks``, ``top_mem_error``, ``top_abort`` and ``top_rot`` pass
       bit-exactly, 4 of 4, in 48 minutes of build and run at a peak of
       4.9 GB
   * - netlists of ``make gate-top-synth`` on commit ad8cf1c (with the
       ``SLOTS`` parameter of ``gb_param_store``, ``gb_seq`` before c0
       became resident)
     - ``gb_cmd`` 28,606 cells, 4,666 flops, slack +380.4 ps; ``gb_seq``
       75,253 cells and 16 RAM macros, 10,402 flops, slack +524.2 ps;
       ``gb_param`` 126,102 cells and 492 RAM macros, 3,877 flops, slack
       +517.1 ps
   * - Icarus from unknown state with these netlists (``gate-top-reset``)
     - the same three checks pass, in 7 minutes on a loaded machine
   * - Verilator top-level tests with these netlists (``gate-top-sim``)
     - not completed. The build was stopped after 80 minutes, still in
       Verilator's front end at 4.9 GB, and was not started again.
   * - netlists of ``make gate-top-synth`` on commit de1c067, before the
       region plan and image cancel changes
     - ``gb_cmd`` 28,606 cells, 4,666 flops, slack +380.4 ps; ``gb_seq``
       75,933 cells and 16 RAM macros, 10,512 flops, slack +431.1 ps;
       ``gb_param`` 126,102 cells and 492 RAM macros, 3,877 flops, slack
       +517.1 ps
   * - Icarus from unknown state with these netlists (``gate-top-reset``)
     - the same three checks pass
   * - Verilator top-level tests with these netlists (``gate-top-sim``)
     - ``top_ks`` (20,094 cycles), ``top_mem_error`` (14,042), ``top_abort``
       (22,010) and ``top_rot`` (154,487) pass bit-exactly, 4 of 4, in 87
       minutes of build and run on a machine loaded well past its cores
   * - netlists of ``make gate-top-synth`` with the image cancel, ``gb_cmd``
       and ``gb_seq`` on commit 53c7069 and ``gb_param`` on bc93263 (the RTL
       of this revision)
     - ``gb_cmd`` 28,606 cells, 4,666 flops, slack +380.4 ps; ``gb_seq``
       76,140 cells and 16 RAM macros, 10,534 flops, slack +546.1 ps;
       ``gb_param`` 126,976 cells and 492 RAM macros, 3,878 flops, slack
       +441.8 ps
   * - Icarus from unknown state with these netlists (``gate-top-reset``)
     - the same three checks pass
   * - Verilator top-level tests with these netlists (``gate-top-sim``)
     - ``top_ks`` (20,094 cycles), ``top_mem_error`` (14,042), ``top_abort``
       (22,010) and ``top_rot`` (154,487) pass bit-exactly, 4 of 4, in 27
       minutes of build and run on four cores

The Verilator model is compiled in 32 groups (``GATE_TOP_GROUPS``), because
the default of one group per compile job needed more memory per compiler than
the machine had.

Not yet run
-----------

- A per-pair report of ``make synth``. Its pair table summarizes the worst
  path to each of the 1,000 worst endpoints of ``gb_top`` (down to
  +333.9 ps on commit de1c067), so a pair of units outside that list is
  known only to have more slack than that.
- ``gb_ntt_sched``, ``gb_ntt_lead`` and the 304-row ``gb_spad_bank_group``
  on this revision. Their RTL has changed since their rows were run only in
  formatting.
- ``make pnr`` as a whole. The forms that have been signed off and those
  that have not are listed in Layout.
- A top-level test on the netlist of the whole ``gb_top``, which is too large
  to simulate here. Apart from ``gb_cmd``, ``gb_seq`` and ``gb_param`` in
  ``gate-top`` and ``gb_modmul`` in ``gate-modmul``, no unit has been
  simulated as a netlist.
