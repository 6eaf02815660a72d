Basis conversion, key inner product and ModDown
===============================================

gb_bconv, gb_kmac and gb_mdown stream limbs from the scratchpad one line at a
time, run fixed-latency arithmetic on them and write whole lines back. Each
unit takes one command at a time from gb_seq, executes its commands in order
and reports every command with one ``done_valid`` pulse after the last write
of that command has been granted. The command layouts are the ``GB_BCC_*``,
``GB_KMC_*`` and ``GB_MDC_*`` fields of the include file, and the arithmetic
is the one given in the arithmetic guide (sections ModUp, Key inner product
and ModDown).

The three units share one rule for scratchpad reads. Read data arrives
exactly ``GB_SPAD_RD_LAT`` cycles after the grant and cannot be stalled, so
a unit never stalls after a read has been granted. Instead it holds back the
read request that would overrun a buffer, and a request, once presented,
stays valid and unchanged until it is granted. Every unit reserves a line of
its output buffer when it presents the read that completes an output line,
and gives the reservation back when the write of that line is granted, or in
gb_kmac when the writer fetches the line pair from the buffer.

gb_bconv
--------

Organization
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - block
     - contents
   * - command register
     - one accepted command waiting for the constant generator
   * - constant generator (``gb_bconv_const``)
     - one ``gb_modmul``, the ``prd`` port to gb_param, working values for
       up to 13 sources and the reducer constant
   * - source banks
     - two banks, each with the source count S, the S source primes and
       the S y constants
   * - read issuer
     - walks the lines of the running command, source position by source
       position, with the constants of that command
   * - MAC array (``gb_bconv_mac``)
     - 256 lanes, each with a 36 x 36 product split in two 36 x 18 halves,
       an 80-bit accumulator and a 76-bit hold register
   * - output reducers (``gb_bconv_reduce``)
     - 64 lanes, six stages, one reduction of the whole sum per output
   * - output buffer (``gb_bconv_out``)
     - eight lines in four quarter RAMs, and the write requester

A command passes through three stages. The generator prepares the next
command while the read issuer runs the current one, and the MAC array,
reducers and output buffer finish earlier lines of the current and previous
commands behind it. When the issuer takes a prepared command it copies the
constants it needs, so a later SETUP can overwrite a bank that earlier
commands still use.

Constants
~~~~~~~~~

A SETUP names the sources: positions 0 to ``SRC_COUNT-1`` are basis indices
``SRC_FIRST`` upward and, with ``EXTRA_EN``, the last position is
``EXTRA_IDX``. The generator reads ``q`` and ``mu`` of every source (kinds
Q and MU, basis index in ``index_a``) and then table entries (kind TABLE,
``index_a`` = k, ``index_b`` = i) in rounds over k. Each entry multiplies
the running product of source i, so the y constant of position i is the
product over every other source k of entry (k, i), reduced modulo ``q_i``.
A product for position i starts only after the previous product for i has
returned, so rounds shorter than the multiplier latency wait. The bank is
written when the last product returns, and the SETUP completes after every
earlier command.

A TARGET builds ``[Src/src_i]_{q_t}`` for every position i as the product
of ``[q_k]_{q_t}`` over the other sources, with ``[q_k]_{q_t}`` equal to
``q_k - q_t`` when ``q_k > q_t`` and ``q_k`` otherwise. TARGET and YSTEP
both need the reducer constant ``m = floor(2^76 / q)`` of their command's
prime. The generator finds it from ``q`` and ``mu`` without a divider:

``m = 16*mu + floor(16 * r / q)``, with ``r = 2^72 mod q = [(2^36 - q)^2]_q``,

where ``r`` comes from the multiplier and the small quotient from four
compare and subtract steps.

Reducers
~~~~~~~~

A sum ``x`` of at most 13 products below ``2^72`` is below ``2^76``. Each
reducer forms ``x1 = floor(x / 2^35)``, the estimate
``floor(x1 * m / 2^41)``, which is at most two below the true quotient,
and the remainder modulo ``2^38``, and subtracts ``q`` or ``2q`` when the
remainder allows. Its output lies in ``[0, q)``. A YSTEP uses the same path
with one product per line, the coefficient times its y constant.

Command timing
~~~~~~~~~~~~~~

The issuer reads the S source lines of output line l in position order,
slot ``SRC_SLOT + i*N/256 + l`` for position i, and writes the line to
``DST_SLOT + l``. Two rules pace the reads that complete a line:

* at least four cycles lie between the grants of two such reads, because
  the hold register of the MAC array drains into the 64 reducers one
  quarter per cycle, and
* one of the eight output lines must be free.

.. list-table::
   :header-rows: 1

   * - command
     - cycles
   * - SETUP
     - ``2S + S(S-1)`` constant reads plus about 20 cycles of latency,
       while earlier commands run
   * - YSTEP
     - 4 per line, ``N/64`` per limb back to back
   * - TARGET
     - ``max(S, 4)`` per line, ``N*max(S, 4)/256`` per limb back to back
   * - first TARGET of a source set
     - adds the build of its constants, up to ``S(S-1)`` products, because
       gb_seq issues it only after the last YSTEP has completed

A command spends about 20 cycles between its last read grant and its last
write grant when nothing else contends for the scratchpad.

Measured cycles
~~~~~~~~~~~~~~~

``make test-bconv`` measured these figures at ``N = 2^12`` with every
request granted at once, and ``make test-bconv-long`` measured the same
rates at ``N = 2^16`` (``N*max(S, 4)/256`` per target, ``N/64`` per YSTEP).

.. list-table::
   :header-rows: 1

   * - sources S
     - cycles per target, back to back
     - SETUP to completion
     - last YSTEP completion to first target completion
   * - 1
     - 64
     - 10
     - 100
   * - 4
     - 64
     - 55
     - 125
   * - 5
     - 80
     - 71
     - 153
   * - 8
     - 128
     - 119
     - 237
   * - 12
     - 192
     - 183
     - 359
   * - 13
     - 208
     - 199
     - 399

Every YSTEP took 64 cycles per limb at ``N = 2^12``.

gb_kmac
-------

gb_kmac adds one extended-digit limb times the key halves into the two
accumulators. For every line it reads acc0 and acc1 (skipped when ``FIRST``
is set), then x, key b and key a. Key a completes the line: from its
response on, 64 lanes issue one quarter per cycle into two ``gb_modmul``
each, ``x*b`` and ``x*a``. Every quarter is registered before it enters
the multipliers, because quarter 0 of key a comes straight from the read
response. The accumulator lines wait in quarter RAMs (four lines deep) until
the products return nine cycles after issue. The sums modulo ``q`` are
registered in the lane groups and go into an output buffer of four line pairs
one cycle later. The writer sends
acc0 to ``ACC0_SLOT + l`` and then acc1 to ``ACC1_SLOT + l``. With
``FIRST`` set the products are written as they are.

The x, b and a lines are held in one register each, so the x read of the
next line is granted no earlier than three cycles after the key-a read of
the current one. A line therefore takes 5 cycles in both modes, and a limb
takes ``5*N/256`` cycles back to back. ``make test-kmac`` measured 5.00
cycles per line with and without ``FIRST`` at ``N = 2^12``.

gb_mdown
--------

gb_mdown has the same structure with 64 lanes of two products. The pre-step
(``OP`` = PRE) reads acc into a quarter RAM and then c, and writes
``acc + SCALE_A * c`` modulo ``q`` to ``DST_SLOT``. A combine reads acc,
conv and c into line registers and writes
``(acc - conv) * s1 + c * s2`` modulo ``q`` over acc. The fused form uses
``s1 = SCALE_A * SCALE_B`` modulo ``q``, computed once per command by a
separate ``gb_modmul`` while the previous command runs, and ``s2 = SCALE_B``.
The plain form uses ``s1 = SCALE_A`` and ``s2 = 1``. With ``USE_C`` clear
the c line is not read and its term is zero, so the pre-step copies acc.

.. list-table::
   :header-rows: 1

   * - command
     - reads per line
     - cycles per line
   * - PRE, with or without c
     - 2 or 1
     - 4
   * - COMBINE with c
     - 3
     - 5
   * - COMBINE without c
     - 2
     - 4

A combine with c takes 5 cycles per line for the same reason as gb_kmac.
``make test-mdown`` measured 5.00 and 4.00 cycles per line for the two
combines at ``N = 2^12``.

Reset
-----

While ``rst_n`` is low, ``cmd_ready``, ``done_valid``, every scratchpad
request and the constant read request of the three units are low. Reset
drops every command in flight and the contents of the banks, so gb_seq must
send a SETUP again before the next YSTEP or TARGET. A command offered in the
first cycle after reset is accepted.

Synthesis
---------

The three units are synthesized at full width and hierarchically, with the
one configuration and set of constraints of the Implementation guide, and
timed at the slow corner against the 2,778 ps clock after the pre-placement
buffering of the flow. At full width they hold 256 MAC lanes with 64
reducers (gb_bconv) and 128 Barrett multipliers each (gb_kmac and
gb_mdown), about three million cells each when flattened.

Lanes that share a constant or a select take it from a register of their
own group, and each group is a module of its own:

.. list-table::
   :header-rows: 1

   * - module
     - contents
     - instances
   * - ``gb_bconv_mac_group``
     - two output lanes of every quarter (8 MAC lanes), the constant copy
       and the output mux over the quarters
     - 32 in ``gb_bconv_mac``
   * - ``gb_bconv_reduce_group``
     - two reducers with their copies of ``m``, ``q`` and ``2q``
     - 32 in ``gb_bconv_reduce``
   * - ``gb_kmac_group``
     - four lanes (8 ``gb_modmul``), the prime, first flag and quarter copies,
       the accumulator quarter mux and the result registers
     - 16 in ``gb_kmac``
   * - ``gb_mdown_group``
     - four lanes (8 ``gb_modmul``), the scalar, prime and select copies, the
       pre-step quarter mux and the result registers
     - 16 in ``gb_mdown``

Every copy register of a group loads in the same cycle as the shared
register that it copies. The result registers of ``gb_kmac_group`` and
``gb_mdown_group`` add one cycle between the sum and the output RAM. A group
is synthesized alone and written out as a timing model, and the unit is
synthesized with every group linked as that model, so the distribution of
the command fields, the read response and its valid and the shared selects
to all groups is timed with its real load. ``gb_kmac_group`` and ``gb_mdown_group`` link their
multipliers as ``gb_modmul`` models in turn.

.. list-table::
   :header-rows: 1

   * - block
     - models linked
     - cells
     - area (µm²)
     - flip-flops
     - RAM macros
     - slack (ps)
   * - gb_bconv_mac_group
     - none
     - 73,299
     - 8,981
     - 2,407
     - 0
     - +721.1
   * - gb_bconv_reduce_group
     - none
     - 27,231
     - 3,508
     - 1,033
     - 0
     - +856.3
   * - gb_bconv
     - 32 + 32 groups, 1 ``gb_modmul``
     - 3,274,277
     - 427,558
     - 117,792
     - 204
     - +866.3
   * - gb_kmac_group
     - 8 ``gb_modmul``
     - 197,942
     - 24,824
     - 8,479
     - 0
     - +417.5
   * - gb_kmac
     - 16 groups
     - 3,336,865
     - 491,769
     - 172,442
     - 816
     - +825.5
   * - gb_mdown_group
     - 8 ``gb_modmul``
     - 197,056
     - 24,806
     - 8,732
     - 0
     - +455.6
   * - gb_mdown
     - 16 groups, 1 ``gb_modmul``
     - 3,336,611
     - 459,703
     - 178,331
     - 408
     - +859.3

Each row is measured by ``make synth-BLOCK`` (for example ``make
synth-kmac_group``), and ``make synth-kmac`` builds any group model that is
missing. Cells, flip-flops and RAM macros include those inside the linked
models. Yosys merges the per-lane copies of the stage-2 flags in the MAC
group, because they load the same value, and buffers the merged register.

The lane groups of gb_kmac and gb_mdown register their results. Without
these registers the accumulator or pre-step quarter entered the group,
passed the quarter mux, the sum with the product and the reduction, and
left as the result that the unit writes into its output RAM. That path
took about 1,600 ps against the 1,111 ps that the port budgets leave
between an input and an output port, and the group runs missed the clock
by 484 and 297 ps. The path now ends at the result registers, and both
units carry their side band one cycle further to the output RAM write.
gb_kmac frees a row pair of its output buffer when the writer fetches it
instead of after the second write, so its four row pairs still cover the
round trip of a line and the line rates are unchanged. The worst path of
``make synth-kmac_group`` runs from an operand port into a ``gb_modmul``
model, and that of ``make synth-mdown_group`` from a ``sel_conv`` port
through the difference to the operand register.

At full width the output and accumulator RAMs are tiled from register-file
macros. Earlier runs at 8 lanes of gb_bconv and 2 lanes of gb_kmac and
gb_mdown missed the clock by 265, 98 and 27 ps. Every failing path started
at a read response valid (``prd_rsp_valid`` in gb_bconv's constant
generator, ``spad_rd_rsp_valid`` in gb_kmac and gb_mdown), which arrives
833 ps into the cycle, selected the operands of every lane and fed the
first multiplier stage (gb_bconv, gb_kmac) or the difference ``acc - conv``
(gb_mdown) in the same cycle. Each unit now registers the selected operands
first. This adds one cycle to the product pipe of gb_bconv's constant
generator, so a SETUP or the first TARGET of a source set completes up to
11 cycles later (see Measured cycles), and one cycle to the side band of
gb_kmac and gb_mdown. The line rates are unchanged.

Verification
------------

Each unit has a C++ testbench that models the scratchpad (random grant
delay, read data ``GB_SPAD_RD_LAT`` cycles after the grant) and, for
gb_bconv, gb_param's constant port (``GB_PRD_LAT`` cycles, in order) with a
table built from the test primes by the extended Euclidean algorithm. The
expected values come from independent C++ integer arithmetic. The
testbenches cover primes just under ``2^36`` and primes spread over
``(2^35, 2^36)``, every input at ``q - 1`` over 13 sources, alpha from 1 to
12, a fused ModDown source set, both banks in use back to back, both
gb_mdown forms at level 1 and at level 47 with and without c, several
digits of gb_kmac, and a reset in the middle of traffic. A Python script
checks over the Chinese remainder theorem that every converted coefficient
equals ``x + e*Src`` with one ``e`` in ``[0, S)`` for all targets.

The three units share one handshake checker (``rtl/sva/gb_handshake_chk.sv``).
The gb_bconv checker instantiates it, and ``gb_kmac_chk.sv`` and
``gb_mdown_chk.sv`` bind it directly with the fields that differ: the
command width, the queue and credit sizes, and the limbs that a command
reads. It checks that requests hold until they are taken, that every
command is reported once and in order, that every read response has its
control entry waiting, that the output credits stay within the buffer and
that every read falls in the limbs of a command already taken.
gb_kmac and gb_mdown also bind the quarter pipeline checker
(``gb_quarter_chk.sv``), which checks that no operand line is overwritten
before its last quarter has been used and that the credits always leave
room in the output line queue (a ``gb_fifo``). The gb_bconv checkers add
that at most 13 products enter one sum, that a finished line finds the hold
register free and that every reduced output lies below ``q``.

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
   * - ``make test-bconv``
     - gb_bconv at ``N = 2^12`` and the excess check
   * - ``make test-bconv-long``
     - the same at ``N = 2^16``, outside CI
   * - ``make test-kmac``
     - gb_kmac at ``N = 2^12``
   * - ``make test-mdown``
     - gb_mdown at ``N = 2^12``
