NTT engine
==========

The NTT engine transforms one limb per command, from a source limb buffer in
the scratchpad to a destination limb buffer, which may be the same. It runs
128 radix-2 butterflies, each on one 8-stage Barrett multiplier (gb_modmul),
and the forward and inverse transforms share every butterfly. The transforms
are the ones defined in the Arithmetic guide, section Number-theoretic
transform: the forward one takes natural order to bit-reversed order, and the
inverse one takes bit-reversed order back to natural order and halves both
outputs of every stage, so that NTT then INTT is the identity.

The engine is built from the modules below.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - gb_ntt
     - block buffer table, fill and drain engines, token pipeline, 128
       butterfly lanes
   * - gb_ntt_ctx
     - the four command contexts, their twiddle seed requests, the choice of
       the next block to fill and the completions in command order
   * - gb_ntt_sched
     - the two compute slots and their windows
   * - gb_ntt_lead
     - scalar twiddle powers of each block's first window
   * - gb_ntt_exp
     - line and twiddle exponent of one window cycle
   * - gb_ntt_bfly
     - one butterfly lane for both directions
   * - gb_xpose
     - four block buffers of 4,096 coefficients, two single-port banks each,
       with the bank control and the cross access to two buffers
   * - gb_xpose_slice
     - 12 bits of every coefficient of the four buffers: their banks, write
       registers and the lane permutations between lines and butterflies
   * - gb_twid
     - twiddle generation from the command's root alone, 128 twiddles per
       cycle, with four seed contexts
   * - gb_twid_pow
     - product tree that raises the root to an exponent given in bits
   * - gb_modmul
     - the shared Barrett multiplier, also used by the other datapath units

Organization
------------

A block is 4,096 coefficients, 16 lines of 256. Every block passes through
one buffer of gb_xpose in four steps. The fill engine reads its 16 lines from
the scratchpad, the block then runs its stages in one of two compute slots,
and the drain engine writes its 16 lines back. A buffer is free again once
its last line write has been granted.

The two compute slots share the butterflies in windows of 16 cycles, slot 0
and slot 1 taking turns. One window runs one stage of one block (2,048
butterflies). A block bound to a slot runs one stage in each of that slot's
windows until it is done, so the 16-cycle write-back of one stage always
falls in the other slot's window. Every butterfly result is written exactly
16 cycles after its operands were read, which is why single-port banks
suffice: in any cycle a buffer is read or written by the butterflies, filled,
or drained, never two of these at once.

Each buffer has two banks of 16 half-lines. Half h of line l lives in bank
``h xor parity(l)``. A stage with a stride of 256 coefficients or more reads
the same half of two lines (``l`` and ``l + 2^(3-k)`` at local stage k),
which always fall into different banks. A stage with a smaller stride reads
one whole line, whose halves are also in different banks. Fill and drain
move whole lines.

Four-step transforms
--------------------

For ``N = 2^n`` above 4,096 the limb is an ``N/4096 x 4096`` matrix in row
order. Phase A runs the first ``n-12`` stages on column blocks, each holding
``16 * 4096 / N`` consecutive lines of every row. Phase B runs the last 12
stages on each row. The forward transform runs phase A from the source and
writes the destination, then phase B in place on the destination. The
inverse transform runs phase B first and phase A second, because
Gentleman-Sande from bit-reversed input strides 1 up to N/2. The twiddles of
both phases are the merged negacyclic ones of the whole transform, so there
is no separate twiddle pass. From N = 16,384 up, a phase starts to read
only after every line of the previous phase of the same command has been
written back. While a command waits at that point, blocks of the next
commands are filled and computed. At N = 8,192 both phases run on the same
two buffers, as described next.

Resident limbs
--------------

A limb of ``N = 8192`` coefficients fits in two buffers, so it is filled once,
kept in its buffers through all 13 stages, and drained once. The fill engine
takes two free buffers and reads the 32 lines of the source in order: row 0
goes to the leader buffer and row 1 to the partner buffer. The single column
stage pairs line l of the leader with line l of the partner. It runs as two
cross windows, which read one half-line from each buffer per cycle (lines 0
to 7 in one window, lines 8 to 15 in the other) and write the results back 16
cycles later. In the second cross window each buffer is read in one bank
and written in the other, because line l and line l + 8 have opposite
parity. The cross windows use the phase A twiddle of local stage 0, which is
``psi^4096`` for every butterfly.

The limb binds to both slots at one window boundary, the leader to the coming
window and the partner to the one after it. Each slot then follows a fixed
plan, one entry per window of that slot:

.. list-table::
   :header-rows: 1

   * - direction
     - leader slot (14 windows)
     - partner slot (13 windows)
   * - forward
     - cross lines 0 to 7, idle, row stages 0 to 11
     - cross lines 8 to 15, row stages 0 to 11
   * - inverse
     - row stages 11 to 0, idle, cross lines 8 to 15
     - row stages 11 to 0, cross lines 0 to 7

The idle window lets the last writes of the cross windows (forward) or of
the partner's last row stage (inverse) land before the next stage reads
them. A limb therefore takes 27 windows, 432 cycles for 416 butterfly
cycles, and the next limb binds at the window after its last. The partner
of an inverse limb is released to the drain engine together with the
leader, one cycle after it, because the last cross window writes both
buffers. The completion check in the checker (``a_write_after_read``)
treats a resident limb as a single phase from source to destination.

Twiddles
--------

A twiddle is ``psi^E`` for an exponent E below N. gb_twid keeps, per seed
context, the powers ``psi^(2^k)`` for k from 0 to n-1 and 128 lane seeds
``theta^bitrev7(g)`` with ``theta = psi^(2^(n-7))``. It derives both from the
command's root while earlier limbs run (a squaring chain of n-1 products and
two product trees of 7 multipliers). At N = 8,192 the chain takes about 110
cycles and the 128 lane seeds follow two per cycle. A lane seed's exponent
has seven bits, so both trees take the seven powers from theta up as leaves,
and lanes 2p and 2p+1 differ only in the top exponent bit.

A butterfly's
twiddle is the product of a lane seed (selected by the butterfly's group
within the line) and a scalar power that is the same for all 128 butterflies
of the cycle. The scalar power is formed by a product tree over the exponent
bits. For a block that continues in its slot, the tree is fed two windows
ahead, so its results arrive exactly when the window runs. For the first
window of a block, the 16 scalar powers are computed into a small set as
soon as the block is chosen for filling. The block binds to a slot only when
every power of its set will have landed before the window reads it, 31
cycles after the first request.

A forward block may bind once the chain is done and the first 16 lane seeds
are written. Stage k reads only the seeds below ``2^(k-4)`` (one seed up to
stage 4), and the remaining seeds arrive two per cycle, far ahead of the
window that first reads them. An inverse block starts at stage 11, which
reads every seed, so it waits for all 128. The checker asserts that no lane
reads a seed that is not yet written (``a_lane_seed_written``).

The per-cycle exponent at local stage k, for block line l (the first line of
a pair), is

``E = 2^s * (1 + 2 * (bitrev4(l and m_k) * 2^(n-12) + bitrev_(n-12)(R)))``

in phase B (row R, ``s = 11 - k``), and ``E = 2^s * (1 + 2 * bitrev4(l and
m_k))`` in phase A (``s = n - 1 - k``), where ``m_k`` keeps the top
``min(k, 4)`` of the four line bits. Phase A uses no lane seeds.

Commands and timing
-------------------

gb_ntt takes the command layout of the include file (``GB_NTTC_*``) and
accepts a command whenever one of its four contexts is free. A context is
taken at acceptance and freed when the command completes, so up to four
commands are in flight. Their blocks interleave freely in the slots, and the
completions are reported in command order, one cycle after the last line
write of the command was granted. ``busy`` is asserted in every cycle in
which the butterflies take operands of a valid block.

.. list-table::
   :header-rows: 1

   * - quantity
     - N = 2^12
     - N = 2^13
   * - butterfly cycles per limb, ``(N/2) * n / 128``
     - 192
     - 416
   * - cycles per limb, back-to-back limbs
     - 192
     - 432
   * - butterfly utilization, back-to-back limbs
     - 100.0 %
     - 96.3 %
   * - butterfly utilization, bursts of one to three limbs
     -
     - 96.3 %
   * - latency from command to done, idle engine, forward limb
     - 590
     - 677

The figures come from ``make test-ntt``. The stream alternates forward and
inverse limbs of different primes, and the scratchpad model grants each
request with a probability of 85 % and returns read data 4 cycles after the
grant. Utilization is the share of busy cycles between the completions of
limbs 8 and 24 (counting from 0) of a stream of 32. The burst stream offers
48 limbs at N = 2^13, a third of them inverse, in bursts of one to three,
each burst once at most one limb is left in flight and after a random gap
of up to 256 cycles; its utilization is taken between the completions of
limbs 4 and 43. A lone forward limb at N = 2^12 first waits about 140
cycles for its twiddle seeds and then runs one stage in each of its slot's windows,
384 cycles for 12 stages, because the other slot stays empty. A lone limb at
N = 2^13 uses both slots. A stream hides the seeds, which are derived in
command order as soon as a context is free.

The butterfly pipeline is 13 cycles: an input stage, the sum and difference
of the inverse transform, its halving, 8 multiplier stages, the sum and
difference of the forward transform, and an output stage.

Lost butterfly cycles
---------------------

The bound checker (gb_ntt_chk) charges every cycle in which the scheduler
issues no butterfly work to the first matching cause of the list below and
prints the counts when the simulation ends, together with the number of
commands, the busy cycles, the cycles in which a command waited for a free
context, the mean latency from acceptance to completion and the number of
cycles spent at each count of commands in flight.

.. list-table::
   :header-rows: 1

   * - cause
     - condition, checked in this order
   * - no command queued
     - no context holds a command
   * - twiddle seeds
     - the block at the head of the ready queue waits for its context's seeds
   * - first-window powers
     - it waits for the 16 scalar powers of its first window
   * - its window
     - it waits for the end of the current window or for a second free slot
   * - fill grants, fill in progress
     - the fill engine is reading a block, with or without a refused request
   * - free buffer
     - a command has a block to fill but no buffer is free
   * - barrier, drain grants
     - a command waits for its first phase to drain before the second phase
       fills, with or without a refused write
   * - lone block
     - the other slot runs a block and nothing else is pending (this includes
       the idle window of a resident limb)
   * - commands finishing
     - everything else, the last blocks of the queued commands

The tables below come from ``make test-top-perf`` (top_uc2_perf, seed 1).
The test runs sixteen jobs of use case 2 on the full scratchpad build and
measures from the record of job 4 to that of job 12, while the later jobs
still run. The checkers count the whole run, from reset to the sixteenth
record, so their tables also hold the start, where the first job's ModUp
has no older job beside it, and the end, where the last job has no younger
one. Each job runs 160 transforms at N = 2^13: 24 INTT of the input,
3 x 24 ModUp NTT, 2 x 9 ModDown INTT and 2 x 23 ModDown NTT. The checker
counts 2,560 commands and 1,064,960 busy cycles, exactly 160 x 416 per
job, so no transform is skipped and no busy cycle is missed.

.. list-table::
   :header-rows: 1

   * - cycles, whole run of sixteen jobs
     - before
     - open reads limited, two seeds per cycle
   * - total
     - 1,232,479
     - 1,177,321
   * - busy
     - 1,064,960 (86.4 %)
     - 1,064,960 (90.5 %)
   * - no command queued
     - 97,781
     - 53,216
   * - twiddle seeds
     - 18,717
     - 12,019
   * - first-window powers
     - 2,294
     - 1,088
   * - its window
     - 11,877
     - 10,688
   * - fill in progress (fill grants 0)
     - 7,783
     - 7,250
   * - free buffer
     - 190
     - 280
   * - barrier (drain grants 0)
     - 0
     - 0
   * - lone block
     - 25,438
     - 25,898
   * - commands finishing
     - 3,439
     - 1,922
   * - a command waits for a free context
     - 151,441
     - 144,566
   * - mean latency, acceptance to completion
     - 1,052
     - 1,028
   * - cycles per job, records 4 to 12
     - 74,353
     - 71,436
   * - utilization from record 4 to record 12 (NTT_BUSY)
     - 89.3 %
     - 93.7 %
   * - 66,560 over the cycles per job
     - 89.5 %
     - 93.2 %

With TOP_SEED = 2 and 3 the window gives 71,124 and 71,278 cycles per job
and 93.8 % and 93.9 % (NTT_BUSY). The lone-block, window and finishing
losses are mostly the idle window of each resident limb (16 cycles of 432),
which no stream can fill.

The tables were made with the sixteen-job test. The test now runs
twenty-four jobs and measures from record 4 to record 22, because over eight
jobs the partial work at the two ends of the window put its two utilization
figures up to 0.54 points apart, beyond the test's 0.5-point check. On the
sequencer with the rotation run-ahead merged, ``make test-top-perf`` gives
70,969, 71,033 and 70,881 cycles per job with TOP_SEED = 1, 2 and 3, and
93.9 % by NTT_BUSY on each.

Waits behind an empty engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cycle with no command queued is lost in gb_seq, not in the engine. The
bound checker gb_perf_chk, bound to gb_top, charges each such cycle to what
the next transform of each job waits for, once for the older job and once
for the younger one, and prints the counts when the simulation ends. The
NTT generator of a context holds its next transform until the transform's
sources are complete, so the checker reads the wait from the condition of
that command and, where the source comes from another unit, follows it back
through that unit's generator: whether the gb_bconv command is issued,
waits for its YSTEPs or for target ring space, and whether the key inner
product that would free the ring waits for key b, key a, its x limb or the
previous digit.

.. list-table::
   :header-rows: 1

   * - next transform waits for
     - before, older job
     - before, younger job
     - after, older job
     - after, younger job
   * - no job in the context
     - 3,972
     - 39,730
     - 3,915
     - 39,666
   * - no transform left in the job
     - 75,695
     - 1
     - 42,920
     - 0
   * - input limb fetch
     - 731
     - 6,806
     - 719
     - 5,261
   * - gb_bconv output limb, TARGET issued
     - 7,717
     - 7,444
     - 4,450
     - 5,712
   * - gb_bconv output limb, YSTEPs not complete
     - 2,494
     - 2,038
     - 193
     - 2,268
   * - target ring full, key inner product waits for key b
     - 3,850
     - 40,825
     - 0
     - 0
   * - target ring full, other
     - 349
     - 196
     - 0
     - 0
   * - q_l INTT waits for gb_mdown's PRE
     - 2,623
     - 0
     - 83
     - 0
   * - command being built or offered
     - 350
     - 741
     - 936
     - 309

Before the change, 29,190 cycles found the older job with no transform left
(its ModDown done, COMBINE and write-back running) and the younger job's
target ring full, its key inner product waiting for key b. That was the
largest loss of the stream. After both changes no cycle waits for key b.
Of the 53,216 cycles without a command, 38,785 fall at the start and the
end of the stream, where one context holds no job, and most of the rest are
the younger job's conversion outputs while the older job has no transform
left.

The checker also times every unit command from issue to completion. The
functional models of ``make test-seq-perf`` take each command at the rate
of the architecture after the commands queued ahead of it, and gb_dma's
model takes 32 commands and completes them out of order. The model column
was measured before the two changes below.

.. list-table::
   :header-rows: 1

   * - command, mean cycles from issue to completion
     - functional model, ten jobs
     - RTL before
     - RTL after
   * - gb_ntt ModUp INTT
     - 780
     - 877
     - 867
   * - gb_ntt target NTT
     - 831
     - 1,053
     - 1,019
   * - gb_ntt ModDown INTT
     - 833
     - 1,279
     - 1,296
   * - gb_bconv SETUP
     - 240
     - 384
     - 341
   * - gb_bconv YSTEP
     - 62
     - 267
     - 273
   * - gb_bconv TARGET
     - 375
     - 548
     - 538
   * - gb_kmac
     - 196
     - 249
     - 244
   * - gb_mdown PRE
     - 129
     - 155
     - 155
   * - gb_mdown COMBINE
     - 129
     - 196
     - 195
   * - gb_kexp
     - 5,851
     - 5,876
     - 5,876
   * - gb_dma input
     - 8,512
     - 3,109
     - 2,473
   * - gb_dma key b
     - 1,230
     - 1,493 (largest 3,222)
     - 1,100 (largest 2,574)
   * - gb_dma c
     - 6,860
     - 2,980
     - 2,101
   * - gb_dma write-back
     - 1,150
     - 1,507
     - 1,435

Every RTL datapath unit is slower than its model by up to a few hundred
cycles, which the other job's work covers. The key b fetch is the one whose
wait reached an empty engine. gb_dma takes one command at a time into a
single register, and each of its read engines takes four limbs. A read that its engine cannot take waits in that
register and holds back every later command, whatever its port. The model
has no such coupling. While one job fetched its 24 input limbs and the
other its c limbs, the ciphertext engine was full, and the younger job's
key b reads waited behind a ciphertext read. Its key inner products
stopped, the target ring filled, and gb_bconv and gb_ntt ran out of its
work just when the older job had none left.

gb_seq now keeps at most two reads of each job open on each read port (the
Sequencer guide, Scoreboard), so that two jobs never offer gb_dma a read
its engine cannot take. Two open limbs keep a port busy at the memory
latency of the test. The second change derives the lane seeds two per
cycle (see Twiddles), which shortens the wait of an inverse limb that
reaches an idle engine by about 70 cycles. Such a limb is offered only
once its sources are complete, and it is accepted at once, because the
engine holds no command. Deriving the seeds of a command while it waits for
a free context, in a fifth seed slot, was tried earlier and changed no
cycle of this test, because such a command always has three older limbs
ahead of it.

The two changes were measured together, but their effects fall on
different rows: the key b waits (40,825 cycles of the younger job before,
none after) belong to the first, and the seed waits (18,717 to 12,019
cycles) to the second.

Barrett multiplier
------------------

gb_modmul returns ``a * b mod q`` exactly ``GB_MODMUL_LAT`` (8) enabled cycles
after its inputs, for ``2^35 < q < 2^36``, inputs below q and
``mu = floor(2^72 / q)``. Its inputs feed the first partial products
directly, so drive them from flip-flops. The datapath is not reset and the
valid pipe is.

.. list-table::
   :header-rows: 1

   * - stage
     - operation
   * - 1
     - four 18 x 18 partial products of ``a * b``
   * - 2
     - ``x = a * b``, 72 bits
   * - 3
     - four partial products of ``floor(x / 2^35) * mu``
   * - 4
     - quotient estimate ``t``, the product shifted down by 37
   * - 5
     - partial products of ``t * q`` modulo ``2^38``
   * - 6
     - ``r = x - t * q`` modulo ``2^38``, below ``3q``
   * - 7
     - subtract ``2q`` when ``r >= 2q``
   * - 8
     - subtract ``q`` when ``r >= q``

Synthesis timing
----------------

Every block of the engine is synthesized with the stock OpenROAD flow for
ASAP7, with the one configuration and set of constraints of the
Implementation guide, and timed with OpenSTA at the slow corner against the
2,778 ps clock after pre-placement buffering. The engine as a whole is too
large for one flat run. Its 128 butterflies come to about 3.2 million cells
and the 173 Barrett multipliers of gb_twid to about 4.1 million. A reduced
lane count does not help, because a line is always 256 coefficients: the
banks and lane permutations of gb_xpose and the scratchpad ports span the
whole line whatever the number of butterflies, and the squaring chain and
four product trees of gb_twid (45 multipliers) do not depend on the lanes
at all.

The engine is therefore synthesized hierarchically, at full size and from
the unchanged RTL. gb_modmul and gb_ntt_bfly are synthesized and timed on
their own. Each netlist, with its ports buffered as placement will buffer
them, is reduced to a slow-corner timing model (setup and hold at every
input, clock to output at every output, from OpenSTA's
``write_timing_model``) and a LEF outline. gb_twid is then synthesized with
its multipliers as models, gb_xpose with its three bit slices as models, and
gb_ntt with its 128 butterflies, gb_xpose and gb_twid as models. The paths
inside a block are timed in the block's own run, and the paths between
blocks are timed in the parent run at the full lane count and fanout.

The butterfly's ports are registered on its own side (an input stage and an
output stage). On the engine side u and v come from the read registers of
gb_xpose, w from the output register of a gb_twid lane multiplier, and the
valid and direction from the token pipeline. q and mu pass through the
four-way context mux, and the results pass through the write permutation of
gb_xpose before its write registers. Both paths are timed in the gb_ntt run.

.. list-table::
   :header-rows: 1

   * - block
     - measured by
     - cells
     - area (µm²)
     - flip-flops
     - RAM macros
     - worst slack (ps)
     - peak memory
   * - gb_modmul
     - ``make synth-modmul``
     - 23,737
     - 2,962
     - 1,019
     - 0
     - 445.7
     - 0.35 GB
   * - gb_ntt_bfly
     - ``make synth-ntt_bfly``
     - 25,113
     - 3,435
     - 2,046
     - 0
     - 899.4
     - 0.35 GB
   * - gb_xpose
     - ``make synth-xpose``
     - 486,755
     - 272,254
     - 18,461
     - 144
     - 1,239.9
     - 2.3 GB
   * - gb_xpose_slice, 12 bits of every coefficient
     - ``make model-xpose_slice`` on 9040634
     - 223,315
     - 94,938
     - 6,144
     - 48
     - 676.8
     - 1.5 GB
   * - gb_twid, 173 gb_modmul models
     - ``make model-twid`` on c3abc87
     - 173,020
     - 540,614
     - 32,705
     - 0
     - 1,041.8
     - 1.2 GB
   * - gb_ntt, 128 gb_ntt_bfly models, gb_xpose and gb_twid models
     - ``make synth-ntt``
     - 25,563
     - 1,272,282
     - 4,488
     - 144, in gb_xpose
     - 954.7
     - 0.76 GB
   * - gb_ntt_sched
     - ``make synth-ntt_sched``
     - 935
     - 110
     - 66
     - 0
     - 403.3
     - 0.30 GB
   * - gb_ntt_lead
     - ``make synth-ntt_lead``
     - 17,456
     - 2,327
     - 3,008
     - 0
     - 555.1
     - 0.33 GB

The gb_xpose and gb_ntt rows were measured on earlier revisions, gb_xpose
flat and gb_ntt while the lane seeds still came from one 16-leaf tree, with
174 multipliers in gb_twid. Neither has been synthesized on the current RTL.

Cells, area and flip-flops of a parent count each model as one cell of its
block's area and none of its flip-flops. The peak memory is the largest
resident size of one process of the run. ``make synth-twid`` first runs
``make synth-modmul`` and writes its model, and ``make synth-ntt`` does the
same for gb_ntt_bfly, gb_xpose and gb_twid, so one call of ``make
synth-ntt`` synthesizes every block of the engine in turn. The models are
written to ``build/syn/abstract``. A later flat gb_xpose run was killed in
its timing step at 11 GB on the shared machine, so gb_xpose is now
synthesized as three bit slices, with the bank control in gb_xpose and the
slices linked as models. One slice needs 1.5 GB at most. On a heavily loaded
machine its run took 2 hours 18 minutes, most of it in technology mapping
and in writing the model. ``make syn-ntt-ctrl`` synthesizes
gb_ntt_bfly, gb_ntt_sched and gb_ntt_lead, each on its own.

The worst path of each run is listed below. gb_ntt_sched and gb_ntt_lead
are worst on paths that pass straight from an input to an output, which
take both port budgets of 30 % in their own runs. In the engine these
ports connect to registers of gb_ntt, and the gb_ntt run times them.

.. list-table::
   :header-rows: 1

   * - block
     - worst path
   * - gb_modmul
     - operand input to a first partial product
   * - gb_ntt_bfly
     - twiddle register to a first partial product of its gb_modmul
   * - gb_xpose
     - fill line input, through the bank parity, to the data input of a
       bank macro
   * - gb_twid
     - lane scalar register, through its buffer tree, to the 128 lane
       multipliers
   * - gb_ntt
     - drain buffer register, through the destination base and limb line
       sum, to the scratchpad write slot output
   * - gb_ntt_sched
     - buffer context input to the token output
   * - gb_ntt_lead
     - window input to the first-window power output

The first runs stopped on two faults of the RTL, which are fixed. The two
write registers of gb_xpose and the lane seeds of gb_twid were indexed
arrays, which Yosys inferred as memories above the flow's limit of 4,096
bits for flip-flops. They are now two registers and one flat vector. The
lane seed pick of gb_twid was then a variable part-select over the seeds of
all four contexts for each of the 128 lanes, and its synthesis ran out of
memory. It now selects the context first and then each lane's seed from its
eight fixed positions. After these changes no path missed, so nothing had
to be pipelined.

The models are written at the slow corner only, so they serve synthesis
timing and not layout. Their setup and hold values do not depend on the
input slew, and hold is not checked before placement. The engine has not
been taken through placement and routing.

Verification
------------

``make test-modmul`` checks gb_modmul against 128-bit integer arithmetic:
edge operands (``(q-1)^2``, zero, one, ``q-1`` times one, values around the
operand splits) for primes just under ``2^36`` and just over ``2^35``,
20,000 random products per modulus with random stalls and gaps, a modulus
that changes on every input, and a reset in mid-traffic.

``make test-ntt`` runs gb_ntt against an independent C++ transform written
from the Arithmetic guide (itself checked against direct evaluation of the
polynomial at N = 2^12): forward and inverse transforms at N = 2^12 to 2^16
with edge and random primes, in place and out of place, edge data, the
identity at every ring degree, 12 interleaved commands of mixed primes,
directions and ring degrees, the utilization streams above (the burst stream
must reach 85 %), and a reset in mid-transform followed by a command in the
first cycle after it. Every
scratchpad grant comes after a random delay. ``make test-ntt-long`` raises
the interleaved commands to 120, with ring degrees up to 2^16.

The bound checkers (gb_ntt_chk, gb_modmul_chk) assert that commands and
scratchpad requests are held until taken, that read data returns exactly
``GB_SPAD_RD_LAT`` cycles after each grant, that every completion matches an
accepted command in order, that a phase never writes a line of its own
source before reading it, that each bank of a block buffer has one user per
cycle, that no lane reads a seed before it is written, and that the Barrett
remainder stays below ``3q`` and then ``2q``.
