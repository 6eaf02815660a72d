Automorphism unit
=================

gb_auto applies the Galois automorphism ``sigma_k`` (``a(X)`` to ``a(X^k)``)
to one limb in NTT form per command. It is present in the KSR build only,
where gb_seq uses it to feed the key inner product of each hoisted rotation.
The unit reads the source limb from the scratchpad and writes the permuted
limb to another place in the scratchpad, at one line per cycle. No arithmetic
is done on the coefficients, so the unit needs no modulus.

Organization
------------

A command waits in a one-entry register until the previous command has
issued its last line, so gb_seq can hand over the next command while the
current one is still streaming. The line walker then steps through the
destination lines ``L = 0 .. N/256 - 1`` in order, one per cycle. The address
remap (``gb_auto_remap``) turns each destination line into its source slot
and its lane shift ``v`` in three registered stages, and the read request
register presents the source slot to the scratchpad.

Read data returns a fixed ``GB_SPAD_RD_LAT`` cycles after the grant and
cannot be stalled. The line's context (destination slot, last flag, ``v``
and bits 7:1 of ``k``) travels beside the read in a delay line of the same
length, and so does the grant itself. The response is written straight
into a 16-line buffer (``gb_auto_obuf``), a 1R1W RAM behind the common
wrapper, with its context in a register beside each entry. The write enable
is the delayed grant, not ``spad_rd_rsp_valid``, because an input port cannot
drive the enables of all 201 macros in time. The two are equal whenever the
scratchpad keeps its fixed latency, and the bound checker asserts it. The lane network (``gb_auto_lanes``) takes
the line at the RAM output, rotates the lanes by ``v`` into its first stage
register and multiplies the lane index by ``k`` into its second, which is
also the write request register. Both stages and the RAM output hold their
line while the write port stalls.

A read is issued only when a place in the buffer has been reserved for its
line. The reservation is taken when the read request register is loaded and
returned when the line is read out of the RAM into the network. With
immediate grants a line holds its reservation for seven cycles, so 16 lines
keep one line per cycle. When writes stall, the network and the RAM output
fill first, reads stop after 16 reserved lines, and no line in flight is ever
dropped.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - next command
     - holds the accepted command
   * - line walker
     - destination line counter of the active command
   * - remap A
     - ``e = 2*bitrev_m(L) + 1``, destination slot
   * - remap B
     - ``P = k*e mod 2^17``
   * - remap C
     - source slot and ``v`` from ``P``
   * - read request
     - source slot, held until granted
   * - read latency
     - ``GB_SPAD_RD_LAT`` cycles in the scratchpad
   * - line buffer
     - up to 16 lines, written by the response
   * - RAM output
     - the oldest line, held until the network takes it
   * - rotate
     - eight rotation levels, swap controls from ``k``
   * - butterfly
     - seven butterfly stages, then held as the write request

Storage
-------

Every line is written into the line buffer and read out of it whole in
one cycle, so its number of macros is set by the line width, not by the
depth. The wrapper maps the 16 x 9,216-bit RAM to 201 register-file macros
of 32 words by 46 bits, the platform's macro with the least area per bit of
width, and any depth up to 32 lines takes the same 201 macros. A depth of
eight already gives one line per cycle, and the depth of 16 costs no more
macros and keeps more lines moving while writes stall.

The flip-flops that remain are the two line-wide stage registers of the
lane network (18,432), the line contexts beside the RAM (512) and the
control. The stage registers stay flip-flops because each is a pipeline
stage of a network that moves every lane in every cycle, and the second one
also holds the write request. The scratchpad response needs no capture
register, because it goes straight into the RAM.

.. list-table::
   :header-rows: 1

   * - figure, ``make synth-auto``
     - value
   * - cells
     - 357,041
   * - area
     - 54,287 µm², 16,600 µm² of it in macros
   * - flip-flops
     - 19,767
   * - RAM macros
     - 201 ``fakeregfile_32x46``
   * - worst setup slack at the slow corner, 2,778 ps clock
     - +840.9 ps

The permutation
---------------

Let ``N = 2^n`` and ``m = n - 8``, so a limb has ``2^m`` lines. In the
block's NTT ordering index ``j`` holds ``a(psi^(2*bitrev_n(j)+1))``, and
``sigma_k(a)`` at index ``j`` is ``a`` at the index ``j'`` with
``2*bitrev_n(j') + 1 = k*(2*bitrev_n(j) + 1) mod 2N``.

Write ``j = 256*L + u`` with line ``L`` and lane ``u``. Then
``2*bitrev_n(j) + 1 = 2^(m+1)*bitrev_8(u) + e`` with
``e = 2*bitrev_m(L) + 1`` below ``2^(m+1)``. Multiplying by ``k`` modulo
``2^(n+1)`` leaves the low ``m+1`` bits equal to those of ``k*e``, whatever
the lane, and adds the carry ``k*e div 2^(m+1)`` to ``k*bitrev_8(u)`` in the
upper eight bits. Every destination line therefore takes all of its 256
coefficients from one source line. With ``P = k*e mod 2^(n+1)``:

.. list-table::
   :header-rows: 1

   * - map
     - rule
   * - source line of destination line ``L``
     - ``S(L) = bitrev_m((P mod 2^(m+1) - 1) / 2)``
   * - lane shift of line ``L``
     - ``v(L) = P div 2^(m+1)``, an 8-bit value
   * - source lane ``w`` of destination lane ``u``
     - ``bitrev_8(w) = (v(L) + k*bitrev_8(u)) mod 256``

Only ``k mod 256`` matters within a line, and only ``k mod 2^(n+1)`` matters
at all. For ``k = 1`` every ``v`` is 0 and ``S(L) = L``.

In bit-reversed lane positions ``x = bitrev_8(u)`` the line must take
position ``x`` from source position ``v + k*x``. The network does this in two
steps, with bit reversal of the lanes on the way in and out done by wiring:

#. The rotator moves position ``z + v`` to ``z``. Level ``b`` (0 to 7)
   rotates by ``2^b`` when bit ``b`` of ``v`` is set.
#. The butterfly moves position ``k*x mod 256`` to ``x``. Stage ``i`` pairs
   positions ``p`` and ``p + 2^i`` (bit ``i`` of ``p`` clear) and swaps them
   when bit ``i`` of ``k*(p mod 2^i)`` is set. The stages run from bit 1 up
   to bit 7. The bit-0 stage of the eight-stage butterfly would never swap,
   because ``k`` is odd, so it is left out.

This works because multiplication by an odd ``k`` is triangular. Bit ``i``
of ``k*x`` is bit ``i`` of ``x`` inverted by a function of the lower bits of
``x`` only, and after the stages for bits below ``i`` those lower bits
already hold the destination's. Both elements of a pair share them, so one
control per pair is consistent. The 254 controls are the bits of
``k*z mod 256`` for ``z`` below 128, formed by doubling
(``k*(z + 2^t) = k*z + 2^t*k``) in the rotate stage. They travel with the
line, so they change at the first line of the next command and no setup
cycle is lost between commands.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock and synchronous active-low reset
   * - ``cmd_valid``, ``cmd_ready``
     - in, out
     - 1
     - command handshake
   * - ``cmd_data``
     - in
     - ``GB_AUC_W``
     - command, fields below
   * - ``done_valid``, ``done_tag``
     - out
     - 1, ``GB_TAG_W``
     - completion pulse and the command's tag
   * - ``spad_rd_req_valid``, ``spad_rd_req_ready``, ``spad_rd_req_slot``
     - out, in, out
     - 1, 1, ``GB_SLOT_W``
     - source line read request (requester ``GB_SREQ_AUTO_RD``)
   * - ``spad_rd_rsp_valid``, ``spad_rd_rsp_data``
     - in
     - 1, ``GB_LINE_W``
     - read data, ``GB_SPAD_RD_LAT`` cycles after the grant (the valid is
       only checked)
   * - ``spad_wr_req_valid``, ``spad_wr_req_ready``, ``spad_wr_req_slot``,
       ``spad_wr_req_wdata``
     - out, in, out, out
     - 1, 1, ``GB_SLOT_W``, ``GB_LINE_W``
     - destination line write (requester ``GB_SREQ_AUTO_WR``)

The parameters ``BUF_DEPTH`` (16) and ``BUF_ADDR_W`` (4) set the line
buffer. The depth must be a power of two, and at least seven lines are
needed for one line per cycle. The testbench of ``make test-auto`` built with
``BUF_DEPTH`` 8 passed with the same back-to-back rates and ran at 1.299
cycles per line with 80 % grants, against 1.255 with 16.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``GB_AUC_TAG``
     - 11:0
     - returned on ``done_tag``
   * - ``GB_AUC_LOGN``
     - 16:12
     - ``n``, 12 to 16
   * - ``GB_AUC_GALOIS``
     - 33:17
     - ``k``, odd, below ``2N``
   * - ``GB_AUC_SRC_SLOT``
     - 49:34
     - first line of the source limb
   * - ``GB_AUC_DST_SLOT``
     - 65:50
     - first line of the destination limb

The source and destination limbs must not overlap, because the unit writes
destination lines while it is still reading source lines.

Command timing
--------------

``cmd_ready`` is high when the next-command register is empty and fewer than
eight commands are open. A command is open from acceptance to its
completion. The first read request follows acceptance by six cycles.
Destination lines are written in ascending order. ``done_valid`` is a
single-cycle pulse in the cycle after the grant of the command's last write,
so any read granted after the pulse sees the whole destination limb.
Completions come in command order, at most one per cycle.

With every request granted at once, a command of ``N/256`` lines completes
``N/256 + 14`` cycles after it is accepted, and back-to-back commands run at
one line per cycle with no gap between them, whatever their sizes and
``k``. Grant delays on either port slow the unit down but never change the
result.

A reset drops every line in flight. A destination limb whose command was
interrupted may be partly written. The ports stay quiet while ``rst_n`` is
low, and a command offered in the first cycle after reset is taken.

Measured cycles
---------------

``make test-auto`` measured the figures below, counting from the
acceptance of the first command to the completion of the last.

.. list-table::
   :header-rows: 1

   * - run
     - grants
     - lines
     - cycles
     - cycles per line
   * - one command, ``N = 2^12``
     - immediate
     - 16
     - 30
     -
   * - one command, ``N = 2^16``
     - immediate
     - 256
     - 270
     -
   * - 64 commands, ``N = 2^12``, random ``k``
     - immediate
     - 1,024
     - 1,038
     - 1.014
   * - 32 commands, ``N = 2^14``
     - immediate
     - 2,048
     - 2,062
     - 1.007
   * - 8 commands, ``N = 2^16``
     - immediate
     - 2,048
     - 2,062
     - 1.007
   * - 32 commands, ``N = 2^13``
     - 80 % per cycle on each port
     - 1,024
     -
     - 1.255

Verification
------------

The testbench in ``dv/unit/auto`` drives gb_auto against a behavioral
scratchpad with random grant delays on both ports and random contents in
unwritten lines. Its reference applies ``sigma_k`` to the coefficient form
of a random limb (coefficient ``i`` moves to ``i*k mod 2N`` and is negated
past ``N``) and takes both limbs to NTT form with its own transform, so it
shares nothing with the line and lane maps above. It also checks the index
rule against that route.

``make test-auto`` runs every odd ``k`` below ``2N`` at ``N = 2^12`` (4,096
values, back to back, with the rotation elements ``5^r`` and ``1``, ``3``,
``5`` and ``2N - 1`` first), twelve values of ``k`` at each of ``N = 2^13``
to ``2^16`` (``1``, ``3``, ``5``, ``2N - 1``, ``5^2`` to ``5^6`` and three
random ones), mixed sizes back to back, ``k`` followed by its inverse modulo
``2N`` (which must give the source back), the rates above and resets in
mid-traffic. It takes about 80 seconds on two cores, most of it the build.
``make test-auto-long`` adds every odd ``k`` at ``N = 2^13`` and 44 values at
each larger size, in about one minute more.

The bound checker ``gb_auto_chk`` asserts that commands and scratchpad
requests hold until taken, that commands are legal, that read data comes
exactly ``GB_SPAD_RD_LAT`` cycles after its grant, that the buffer
reservations stay within the depth, that read data always finds a free
line in the buffer, that every write falls in the oldest open command's
destination limb and hits each of its lines exactly once, and that each
completion carries the oldest open tag after all of that
command's lines.
