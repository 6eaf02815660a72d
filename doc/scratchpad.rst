Scratchpad and key expansion
============================

All polynomial data between the units of Goby-FHE passes through gb_spad, a
64 MiB scratchpad of 96 single-port banks. Key a-halves are written into it
by gb_kexp, which expands each limb on chip from a 256-bit seed with
SHAKE128. This chapter describes how both units are organized, what you can
rely on at their ports, and the figures their tests measure.

Scratchpad organization
-----------------------

Each bank holds 32 coefficients of 36 bits per row, so a bank word is 1,152
bits. Eight banks form a group, and a line of 256 coefficients is one row of
one group. The twelve groups work independently, so up to twelve lines move
in every cycle.

Line slot ``s`` lies in group ``s mod 12`` at row ``s div 12``. Consecutive
lines of a limb therefore rotate over the groups, and a unit that streams a
limb at one line per cycle meets every group once in twelve cycles.

.. list-table::
   :header-rows: 1

   * - configuration
     - ``ROWS``
     - slots
     - capacity
   * - full size
     - 4,864
     - 58,368
     - 64 MiB (1,152 bits x 96 banks x 4,864 rows)
   * - layout configuration
     - 304
     - 3,648
     - 4 MiB

Each bank sits behind the single-port RAM wrapper. Only control state is
reset. Bank contents are undefined after reset and no unit may read a line
that it has not written since.

The RTL decodes a slot without a divider. The residue mod 4 is the two low
bits, and the residue mod 3 is the sum of the base-4 digits, added one-hot in
a three-level tree. The two residues together are the group code
``4*(s mod 3) + s mod 4``, which is equal for two slots exactly when their
groups are. The one-hot group select is the AND of the one-hot residues. The
row is the product of the slot and 43,691, shifted right by 19 bits, which is
exact for every 16-bit slot. The unit test checks the select, the code and
the row against ``s mod 12`` and ``s div 12`` for every slot below
``12*ROWS``.

Requesters and timing
---------------------

Thirteen requesters share the scratchpad, one line port each, numbered as in
the include file (``GB_SREQ_*``). A requester presents at most one request
per cycle and holds it, unchanged, until ``req_ready`` is asserted. The
arbiter decides in the same cycle, so a request can be granted in the cycle
it first appears. While reset is asserted, ``req_ready`` and ``rsp_valid``
stay low.

A read granted in cycle ``t`` returns its line with ``rsp_valid`` in cycle
``t + 4``. Responses come back in grant order and cannot be stalled. Because
a group serves one access per cycle and accesses reach the banks in grant
order, a read sees every write to the same slot that was granted before it.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
   * - ``t``
     - slot decode, arbitration, ``req_ready``, write data steered to its
       group
   * - ``t + 1``
     - registered grant drives the bank group (row, write enable, data)
   * - ``t + 2``
     - bank output is registered
   * - ``t + 3``
     - return mux from twelve groups to thirteen requesters, registered
   * - ``t + 4``
     - ``rsp_valid`` and ``rsp_data``

The registers after the grant, after the bank and after the return mux cut
the 13-to-12 crossbar of 9,216-bit lines into three short paths.

Arbitration and the grant bound
-------------------------------

Each requester has an age counter that counts the cycles its current request
has waited. It saturates at ``GB_SPAD_AGE_LIMIT`` (16), and a request whose
counter has reached the limit is aged. For every group the arbiter grants:

1. the aged request with the lowest requester number, if any request for the
   group is aged;
2. otherwise the request with the lowest requester number.

The RTL forms no pick per group. It compares the requests in pairs on their
group codes, and a request is granted unless another request for the same
group beats it. A request beats another when it is aged and the other is not,
or when both are equally aged and its number is lower. This gives the same
grants as the rule above, with a path from ``req_slot`` to ``req_ready`` of
the slot decoder, one 4-bit compare and a 12-input OR. The per-group grants
that steer the write data are ``req_ready`` ANDed with the group select, so
the wide steering selects load ``req_ready`` only through these gates.

Every request is granted within 27 cycles of its first cycle, that is,
``req_ready`` is asserted no later than cycle ``t0 + 27`` for a request that
appears in cycle ``t0``. In general the bound is
``GB_SPAD_AGE_LIMIT + GB_SPAD_NUM_REQ - 2``.

The bound follows from two facts. A group grants a request in every cycle in
which it has one, and a requester that has just been granted needs 16 more
cycles before its next request is aged. A request therefore waits at most 16
cycles before it is aged, and after that only aged requests of lower number
can pass it, each requester at most once. At most 11 of the other 12 can pass
it this way. For all 12 to pass, each of them and the request itself would
have to be waiting, unserved, in the last cycle before the request aged,
although the group grants one of its waiting requests in every cycle.

The bound is reached. When requester 0 takes the group in every cycle while
the other twelve requesters wait on the same group, requester 12 waits
exactly 27 cycles.

Key expansion
-------------

gb_kexp expands one key-a limb per command. The command carries the tag,
``LOGN``, the prime ``q``, the key set and digit bytes, the destination slot
and the seed (``GB_KXC_*``). For each command a lane:

1. absorbs the 34 bytes seed || KEYSET || DIGIT (seed byte 0 first) as one
   padded SHAKE128 block, with 0x1F after the message and 0x80 in the last
   byte of the 168-byte rate;
2. squeezes 168-byte blocks, one Keccak-f[1600] round per cycle, so one block
   takes 24 cycles;
3. cuts the output stream into consecutive 5-byte little-endian chunks (a
   chunk may span two blocks), masks each to its low 36 bits and rejects it
   if it is not below ``q``;
4. writes the first ``N = 2^LOGN`` accepted values in order, 256 per line, to
   slots ``DST_SLOT + k`` for line ``k``.

``done_valid`` pulses once per command with its tag, after the last line of
the limb has been granted by the scratchpad. There are 24 lanes, each running
its own command, so commands complete in any order.

Lane organization
~~~~~~~~~~~~~~~~~

A lane keeps its 1,600-bit state in flops and runs one round per cycle. A
finished block waits in the state until the sampler takes it, and the next
block starts in the same cycle. The sampler holds the block in a window that
it shifts by ten bytes at a time into a 19-byte stream register, and tests up
to two chunks per cycle (one when the current segment has one place left).
That is 10 bytes per cycle against the 7 bytes per cycle that the round
produces, so the sampler keeps pace with one block in 17 of every 24 cycles.

Accepted values are gathered into segments of 32 coefficients (one bank
word). Finished segments are written over two write buses into a line
assembly buffer of eight 1R1W RAMs of 1,152 bits by 48 words, one RAM per
segment position and two line buffers per lane. The first bus is granted
round-robin over the lanes, the second to the lowest lane that wants a
different RAM. A complete line is read from all eight RAMs in one cycle
into the single scratchpad write request, chosen round-robin over the lanes,
and held there until granted.

A lane holds a second read-out context, so it can start its next command
while the last lines of the old limb still drain from its line buffers. The state, window, stream and gather registers come to 102,000
flops over the 24 lanes. The assembly RAMs replace the 221,184 flops that a
line register per lane would need.

Rate
~~~~

With every lane busy the lanes produce 24 x 168 bytes every 24 cycles, that
is 168 bytes of SHAKE output per cycle. A lane goes idle in the cycle in which
its last segment is granted, and it is offered to the command port one cycle
later, because its idle flag depends on the segment arbiters of all lanes.
It runs the first round of the new command while the seed loads, so a lane
with a command waiting loses one round per limb. A round is also lost when
two lanes are offered in the same cycle, because the command port takes one
command per cycle, and when a sampler has not emptied its window when the
next block is ready. The block in flight when a limb completes is
discarded.

With primes just under ``2^36`` nearly every chunk is accepted, so a limb of
``N = 2^13`` needs 244 blocks. A prime just over ``2^35`` accepts about half
of the chunks and needs twice the output.

Measured results
----------------

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - measured by
   * - worst grant wait, random traffic from 13 requesters
     - 17 cycles
     - ``make test-spad``
   * - worst grant wait, 24 of 32 slots in one group
     - 26 cycles
     - ``make test-spad``
   * - worst grant wait, directed worst case
     - 27 cycles (the bound)
     - ``make test-spad``
   * - grant bound and group exclusivity
     - proved at 13 requesters (and at 5 and 7), bound reached at 13
     - ``make formal-spad``
   * - SHAKE output with commands waiting for every lane, ``N = 2^13``
     - 167.91 bytes per cycle (target 168)
     - ``make test-kexp``

Formal proof
~~~~~~~~~~~~

``make formal-spad`` runs five SymbiYosys tasks on the arbiter and the slot
decoders, which took 2 min 1 s of wall time on the loaded shared machine.
Each task has a limit of wall time (10 minutes, 20 for ``prove_13``), and a
task that reaches it fails the target. Requests are free inputs, and the
rule that a request holds its group until it is granted is an assumption.
The arbiter proofs take the group of each request as a free index below the
group count and give it to the arbiter as its group code, because the
decoders are proved on their own and any code that is equal exactly for
equal groups gives the same grants.

.. list-table::
   :header-rows: 1

   * - task
     - size
     - result
   * - ``decode``
     - every 16-bit slot
     - the decoders give ``s mod 12`` and ``s div 12`` (complete)
   * - ``prove_5``
     - 5 requesters, 2 groups, age limit 6, bound 9
     - grant within the bound and one grant per group and cycle (complete,
       k-induction at depth 1, 1 s)
   * - ``prove_7``
     - 7 requesters, 2 groups, age limit 8, bound 13
     - as ``prove_5`` (complete, k-induction at depth 1, 3 s)
   * - ``prove_13``
     - 13 requesters, 12 groups, age limit 16, bound 27
     - as ``prove_5`` (complete, k-induction at depth 1, 79 s of wall time
       and 46 s of CPU time)
   * - ``reach_13``
     - 13 requesters, 12 groups, age limit 16
     - a wait of exactly 27 cycles is reached (cover, depth 32)

At full size the bound is not inductive on its own, and without help neither
PDR (20 minutes) nor k-induction (10 minutes) finished, while bounded model
checking stalled at depth 28. The harness therefore asserts two
strengthening invariants, and the induction proves them together with the
bound. Neither is assumed. Every proof task uses smtbmc with yices.

* The age counter of every request equals the cycles it has waited,
  saturated at the age limit.
* For every ``e`` from 0 to ``NUM_REQ - 2``, if any request has waited at
  least ``AGE_LIMIT + e`` cycles, then at most ``NUM_REQ - 1 - e`` requests
  have waited more than ``e`` cycles.

The second invariant is the counting argument of the grant bound in a form
that holds from one cycle to the next. While a request is aged, every grant
in its group goes to another aged request, and a requester that has just
been granted cannot be aged again within the limit. The requesters granted
in its group in the last ``e + 1`` cycles are therefore distinct, and none of them has
waited more than ``e`` cycles. At ``e = NUM_REQ - 2`` the invariant leaves
the waiting request as the only aged one, so it is granted. The argument
needs an age limit of at least ``NUM_REQ - 1``, which holds at every size
above.

``prove_13`` was also run on two faulty copies, an arbiter without aging and
a harness with a bound one cycle shorter. Neither closed. The scratchpad
checker runs the bound, group exclusivity and both invariants
(``age_tracks_wait`` and ``waiting_behind_aged``) as concurrent assertions
during every simulation of the full-size unit.

Synthesis
~~~~~~~~~

Both units are synthesized at full size and hierarchically with ``make
synth-UNIT`` and timed at the slow corner against the 2,778 ps clock. The
repeated blocks are synthesized alone and linked into the unit run as
slow-corner timing models (Implementation guide, Timing models):

- gb_kexp links its 24 ``gb_kexp_lane`` (Keccak permutation, sampler and
  line context).
- gb_spad links its 12 ``gb_spad_bank_group`` (eight banks and the output
  register) and 32 ``gb_spad_slice``. A slice carries one coefficient of
  every bank, 288 bits of each line, through the write steering from the 13
  requesters to the 12 groups and the return mux from the 12 groups to the
  13 requesters, with the access and response registers of those bits.
  gb_spad keeps the decoders, the arbiter, the grant encoding and the
  row, owner and valid registers, and drives the grant and return selects
  of all 32 slices.

gb_spad was synthesized with the 4 MiB depth (``SPAD_ROWS`` = 304), the
depth that ``make synth`` uses, with ``make synth-spad SYN_SPAD_ROWS=304``.
Only the bank groups depend on the depth.

.. list-table::
   :header-rows: 1

   * - block
     - models linked
     - cells
     - area (µm²)
     - flip-flops
     - RAM macros
     - slack (ps)
   * - gb_kexp_lane
     - none
     - 32,660
     - 4,669
     - 4,407
     - 0
     - +759.3
   * - gb_kexp
     - 24 lanes
     - 860,812
     - 161,570
     - 108,231
     - 144 ``fakeregfile_64x64``
     - +244.8
   * - gb_spad_bank_group, 304 rows
     - none
     - 59,481
     - 227,732
     - 9,217
     - 80 ``fakeram7_256x256``
     - +80.7
   * - gb_spad_slice
     - none
     - 179,302
     - 18,813
     - 7,200
     - 0
     - +1,485.9
   * - gb_spad, 304 rows
     - 12 bank groups, 32 slices
     - not finished
     -
     -
     -
     -

Cells, flip-flops and RAM macros include those inside the linked models.
The worst path of gb_kexp runs from a lane's segment request through the
segment arbiters to the grant of all 24 lanes. The gb_kexp run with 24 lane
models took under 10 minutes on the loaded build machine, where 8 flattened
lanes had taken 26 minutes.

Before the register of free lanes was added, the worst path of gb_kexp ran
from a sampler's segment count through the segment arbiters of all lanes
and the idle flags to ``cmd_ready``. The path lengthens with the lane
count, and its slack fell from +699.3 ps at 4 lanes to +267.3 ps at 8
lanes. ``cmd_ready`` and the lane choice now come from that register (see
Rate), which ends the path at a flop.

In the earlier run at one coefficient per bank (``make synth-spad
SYN_SPAD_ROWS=304 SYN_PARAMS="BANK_COEFS 1"``, 229,911 cells, +315.8 ps),
the longest path of gb_spad ran from a request slot through the group
decoder and the arbiter to ``req_ready``. It is combinational from input to
output and has 1,111 ps between the port delays, of which it took 795 ps.
The one-hot residue tree, the pairwise arbiter and the grants formed after
``req_ready`` (see Arbitration and the grant bound) keep it short. A pick
per group with the steering selects taken from the picks missed by 113 ps.
A pick per group fed by the one-hot selects missed by 0.4 ps, because
synthesis merged its per-group terms with the steering selects and put their
buffer tree on the path.
That reduced synthesis took 20 minutes and 1.0 GB of memory.
