Interface
=========

Goby-FHE is a CKKS key-switching engine. You give it a polynomial in NTT form
over the first l+1 limbs of a ciphertext modulus, together with the
ciphertext's (c0, c1), and it writes (c0', c1'), the key-switched result added
into (c0, c1) and optionally rescaled by q_l. Jobs are 64-byte descriptors
that software places in four queue rings in host memory. The block fetches
them over its ciphertext port, runs them, writes the results back to host
memory and reports each descriptor in a 64-byte record on a status ring.
Parameters (primes, roots, conversion tables, seeds and the key directory)
are loaded from a parameter image into one of eight slots.

This document gives everything that is seen at the ports and registers of
``gb_top``. Field positions, codes and offsets are also defined in the shared
include file ``rtl/include/gb_defs.vh`` and in the software header
``sw/gb_regs.h``. The arithmetic that a job performs is specified in the
Arithmetic guide and is not repeated here.

Builds and parameters
---------------------

One top module, ``gb_top``, serves both builds. They differ in the value of
``KSR`` and in their file lists.

.. list-table::
   :header-rows: 1

   * - parameter
     - values
     - meaning
   * - ``KSR``
     - 0 (default, KS build, ``rtl/gb_ks.f``), 1 (KSR build, ``rtl/gb_ksr.f``)
     - 1 adds ``gb_auto`` and the ROT opcode. A KS build rejects ROT with
       UNSUPPORTED.
   * - ``SPAD_ROWS``
     - 4,864 (default, 64 MiB), 304 (4 MiB layout configuration)
     - scratchpad rows per bank. It sets the TOO_LARGE limit.
   * - ``ONE_LIMB_RINGS``
     - 0 (default), 1
     - 1 makes every internal ring one limb deep. Results are the same, only
       slower. It is a test configuration.

Both builds have the same ports.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 360 MHz in the target library
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``irq``
     - out
     - 1
     - level interrupt, active high
   * - ``s_axil_*``
     - slave
     - 12-bit address, 32-bit data
     - AXI4-Lite control port (registers)
   * - ``m_ct_*``
     - master
     - 64-bit address, 512-bit data, 5-bit ID
     - AXI4 ciphertext port, read and write
   * - ``m_key0_*``
     - master
     - 64-bit address, 512-bit data, 5-bit ID
     - AXI4 key port 0, read only
   * - ``m_key1_*``
     - master
     - 64-bit address, 512-bit data, 5-bit ID
     - AXI4 key port 1, read only

The AXI4-Lite slave has the signals ``awvalid``, ``awready``,
``awaddr[11:0]``, ``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[31:0]``,
``wstrb[3:0]``, ``bvalid``, ``bready``, ``bresp[1:0]``, ``arvalid``,
``arready``, ``araddr[11:0]``, ``arprot[2:0]``, ``rvalid``, ``rready``,
``rdata[31:0]`` and ``rresp[1:0]``, each with the prefix ``s_axil_``.

The ciphertext master has the full AXI4 read and write channels without the
optional lock, QoS, region and user signals: ``awvalid``, ``awready``,
``awid[4:0]``, ``awaddr[63:0]``, ``awlen[7:0]``, ``awsize[2:0]``,
``awburst[1:0]``, ``awcache[3:0]``, ``awprot[2:0]``, ``wvalid``, ``wready``,
``wdata[511:0]``, ``wstrb[63:0]``, ``wlast``, ``bvalid``, ``bready``,
``bid[4:0]``, ``bresp[1:0]``, ``arvalid``, ``arready``, ``arid[4:0]``,
``araddr[63:0]``, ``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]``,
``arcache[3:0]``, ``arprot[2:0]``, ``rvalid``, ``rready``, ``rid[4:0]``,
``rdata[511:0]``, ``rresp[1:0]`` and ``rlast``, each with the prefix
``m_ct_``. The key masters ``m_key0_`` and ``m_key1_`` have the same read
channels and no write channels.

Clock and reset
---------------

Everything runs on ``clk``. ``rst_n`` is sampled on the rising edge of
``clk``. You must hold it low for at least 16 consecutive cycles.

While ``rst_n`` is low, every port refuses transfers and ``irq`` is low. On
the AXI4-Lite slave ``awready``, ``wready``, ``arready``, ``bvalid`` and
``rvalid`` are low. On each master ``awvalid``, ``wvalid``, ``arvalid``,
``bready`` and ``rready`` are low.

A reset returns every register to its reset value (see the register tables),
pauses every queue, empties every parameter slot (no active image,
generation 0) and ends every job without a status record.
The block forgets its open AXI transactions. You must therefore reset or
isolate the far end of all three AXI masters together with the block, so that
every read burst whose data has not been delivered and every write burst that
is not complete is discarded before ``rst_n`` is released. A destination that
was being written when reset came is undefined. Memory that the block had
finished writing keeps its contents, including status records already
written.

A master may present its first transfer on the AXI4-Lite slave in the first
cycle after ``rst_n`` goes high, and the block completes it normally.

An AXI4-Lite access that is in progress when ``rst_n`` goes low is dropped.
Its response is never given, an address or data beat already taken is
discarded, and the reset returns every register to its reset value whether or
not the write was performed. You must therefore reset the control port's
master together with the block, or make it abandon the access. A VALID that
is still high in the first cycle after the reset starts a new access.

Control port
------------

The AXI4-Lite slave accepts one write and one read at a time. The address and
data channels of a write may arrive in either order or together. ``awprot``
and ``arprot`` are ignored. Every register is 32 bits wide at a 4-byte
aligned address.

.. list-table:: Responses of the control port
   :header-rows: 1

   * - access
     - response
     - effect
   * - aligned, mapped, ``wstrb`` = 4'b1111 (writes)
     - OKAY
     - the register is read or written
   * - write to a read-only register or field
     - OKAY
     - the write has no effect on it
   * - address with ``addr[1:0]`` not zero
     - SLVERR
     - no effect, read data 0
   * - aligned address that is not in the register map
     - DECERR
     - no effect, read data 0
   * - write to a mapped address with any ``wstrb`` other than 4'b1111
     - SLVERR
     - no effect

The rows are checked in the order of the table from the third row on, so a
misaligned write with partial strobes gets SLVERR and an unmapped write with
partial strobes gets DECERR. A read and a write can be in progress together.
If both touch one register, their order is free. Wait for the write response
before you read when the order matters.

Register map
------------

Offsets are from the start of the control port. Reserved bits read as zero
and ignore writes. Access types are RO (read only), RW (read and write), W1C
(write 1 to clear) and WO (write only, reads as zero).

.. list-table:: Global registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ID
     - RO
     - 0x534B4247
     - block identifier ("GBKS" in little-endian byte order)
   * - 0x004
     - CONFIG
     - RO
     - build
     - bit 0 is ``KSR``, bits 31:16 are ``SPAD_ROWS``
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - pending interrupt causes, see Interrupt
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - one enable bit per cause, bits 3:0
   * - 0x020, 0x024
     - CYCLE_LO, CYCLE_HI
     - RO
     - 0
     - cycles since reset ended, 64 bits
   * - 0x028, 0x02C
     - NTT_BUSY_LO, NTT_BUSY_HI
     - RO
     - 0
     - cycles in which the NTT butterflies did useful work, 64 bits
   * - 0x030, 0x034
     - IDLE_LO, IDLE_HI
     - RO
     - 0
     - cycles in which the NTT engine had no transform queued or running,
       also while a job in flight waits, 64 bits
   * - 0x038
     - JOBS
     - RO
     - 0
     - KS and ROT jobs that ended with status OK, wraps at 2^32

JOBS advances together with S_PROD, when the job's record has received its
write response. The 64-bit counters are not latched as a pair. To read one, read HI, then
LO, then HI again, and repeat if the two HI values differ.

.. list-table:: Queue registers, queue q at 0x100 + 0x20*q
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - +0x00
     - Q_BASE_LO
     - RW
     - 0
     - ring base address bits 31:6, bits 5:0 read as zero
   * - +0x04
     - Q_BASE_HI
     - RW
     - 0
     - ring base address bits 63:32
   * - +0x08
     - Q_SIZE
     - RW
     - 0
     - bits 4:0, log2 of the ring's entries (1 to 16)
   * - +0x0C
     - Q_PROD
     - RW
     - 0
     - producer index, the doorbell
   * - +0x10
     - Q_CONS
     - RO
     - 0
     - consumer index
   * - +0x14
     - Q_CTRL
     - WO
     - 0
     - bit 0 RUN, bit 1 PAUSE, bit 2 DRAIN, bit 3 ABORT
   * - +0x18
     - Q_STATUS
     - RO
     - 0x2
     - bit 0 RUNNING, bit 1 PAUSED, bit 2 DRAINING, bit 3 ABORTING,
       bit 4 FETCH_ERROR

.. list-table:: Status ring registers
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - 0x200
     - S_BASE_LO
     - RW
     - 0
     - ring base address bits 31:6, bits 5:0 read as zero
   * - 0x204
     - S_BASE_HI
     - RW
     - 0
     - ring base address bits 63:32
   * - 0x208
     - S_SIZE
     - RW
     - 0
     - bits 4:0, log2 of the ring's entries (1 to 16)
   * - 0x20C
     - S_PROD
     - RO
     - 0
     - producer index, records written
   * - 0x210
     - S_CONS
     - RW
     - 0
     - consumer index, records the host has taken

.. list-table:: Slot registers, slot s at 0x300 + 0x10*s
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - contents
   * - +0x0
     - P_STATE
     - RO
     - 0
     - bit 0 VALID (the slot has an active image), bit 1 ACTIVE (index of the
       active image), bit 2 LOADING, bit 3 PARKED, bits 11:8 references on
       image 0, bits 15:12 references on image 1
   * - +0x4
     - P_GEN
     - RO
     - 0
     - generation of the active image

Every other address from 0x000 to 0xFFC is unmapped, including 0x11C, 0x13C,
0x15C and 0x17C in the queue blocks and +0x8 and +0xC in the slot blocks.

A write to Q_SIZE or S_SIZE whose bits 4:0 lie outside 1 to 16 is ignored and
the register keeps its value. Bits 31:5 of the write are ignored, so 0x25
sets the size to 5. Change Q_BASE and Q_SIZE only while the queue is
paused and Q_PROD equals Q_CONS. Change S_BASE and S_SIZE only while every
queue is paused and no job is in flight. Otherwise the ring that a descriptor
is fetched from, or a record written to, is undefined.

Queues
------

Each queue is a ring of 2^Q_SIZE descriptors of 64 bytes at Q_BASE. Q_PROD
and Q_CONS are free-running 32-bit indices. Descriptor index i lies at
Q_BASE + (i mod 2^Q_SIZE)*64. To submit, write the descriptor to memory and
then write the new Q_PROD. The queue holds Q_PROD - Q_CONS descriptors
(modulo 2^32), and you may have at most 2^Q_SIZE outstanding. Beyond that,
the descriptors that the block reads are undefined.

The block fetches descriptors of a running queue in index order, one 64-byte
read at a time, and may fetch one descriptor ahead of launch. Q_CONS advances
by one when a descriptor leaves the ring: when it is launched as a job, sent
to the parameter unit or completed as a rejection. From then on you may
overwrite its entry. An entry from Q_CONS up to Q_PROD must not be changed,
or the descriptor that the block reads is undefined. Every descriptor below
Q_CONS produces exactly one status record, except those ended by a reset.

Jobs of the running queues are launched round-robin while a job context is
free. Records of one queue are written in descriptor order. The order between
queues is free. A job of one queue can start while an older job of the same
queue is still running, unless it has FENCE set (see Ordering and hazards).

Queue control
~~~~~~~~~~~~~

A queue is in exactly one of four states, shown in bits 3:0 of Q_STATUS. You
change it by writing Q_CTRL. When one write sets several bits, only the
highest-numbered one acts.

.. list-table:: Queue control
   :header-rows: 1

   * - command
     - from
     - result
   * - RUN
     - PAUSED, DRAINING
     - RUNNING. It clears FETCH_ERROR. It is ignored while Q_SIZE or S_SIZE
       is zero.
   * - PAUSE
     - RUNNING, DRAINING
     - PAUSED at once. No further descriptor is launched. Jobs in flight
       finish and write their records. PAUSE never sets the STOPPED cause,
       also when it ends a drain.
   * - DRAIN
     - RUNNING, PAUSED
     - DRAINING. The block latches Q_PROD as the drain target and launches
       every descriptor below it. When Q_CONS reaches the target and every
       launched descriptor has its record, the queue goes to PAUSED and sets
       the STOPPED cause. It clears FETCH_ERROR. It is ignored while Q_SIZE
       or S_SIZE is zero.
   * - ABORT
     - RUNNING, PAUSED, DRAINING
     - ABORTING. Every job of the queue that is in flight ends with ABORTED.
       The fetched descriptor that was not yet launched is dropped and stays
       in the ring (Q_CONS does not move). When every ABORTED record is
       written, the queue goes to PAUSED and sets the STOPPED cause.

A command from any other state is ignored. After reset every queue is PAUSED.

A doorbell during a drain is kept. The drain still stops at the target it
latched, and the descriptors above the target wait for RUN. A doorbell during
an abort is kept as well. While the queue is ABORTING, at most one
descriptor fetch of it, requested before the abort took effect, can still
appear on the port, and its response is discarded. The new descriptors wait
for RUN after the abort has ended in PAUSED.

During an abort, a job whose record was already determined (its write-back
had completed) keeps its own status. A job that finishes in the same cycle as
the abort takes effect reports either its status or ABORTED; the choice is
free. An ABORTED KS job may have written part of its destination. The
destination of an ABORTED job is undefined. An abort also cancels the
queue's PARAM_LOAD when that load is parked or is running and has not yet
committed. A cancelled load writes an ABORTED record, and the slot keeps its
active image and generation. A load that committed before the abort took
effect writes its own OK record. A load that ends in the same cycle as the
abort takes effect reports either outcome, and the choice is free, but an
ABORTED load never commits later. Either way the abort completes after that
record. A full status ring holds the ABORTED
records back like any other record, and the abort completes when they are
written. Other queues are not affected.

An abort stops the issue of the queue's work at once. A cancelled load
stops its image read: no image burst appears on m_ct later than four cycles
after BVALID of the ABORT write rises, and a burst already presented then
completes under the AXI rules. The ABORTED records become ready when the
commands already issued for those jobs have finished (each unit command is
bounded by one limb of work) and every burst that the jobs and the load had
outstanding has returned its last response. The longest unit
command is the expansion of one key-a limb on one SHAKE128 lane, and a
command offered before the abort can still start when a lane frees, so the
abort takes at most two such expansions one after the other, plus the return
of the reads in flight and the record write. One expansion takes about 0.72N
cycles for primes near 2^36 and about 1.45N cycles for primes just above
2^35, because of rejection sampling, so with a memory latency of T cycles an
abort ends within about 3N + 2T + 512 cycles. It never waits for a job to
run to its end.

A read error on a descriptor fetch writes a DESC_ERROR record for that index,
sets FETCH_ERROR and pauses the queue, and sets the STOPPED cause. A
DESC_ERROR record never sets the RECORD cause. Q_CONS
does not move, so RUN or DRAIN fetches the same descriptor again.
A fetch whose response has not arrived when an abort takes effect is
discarded with its response, so an error on it writes no record and leaves
FETCH_ERROR clear.

Status ring
-----------

The status ring has 2^S_SIZE records of 64 bytes at S_BASE. The block writes
record index i to S_BASE + (i mod 2^S_SIZE)*64 and then increments S_PROD.
You increment S_CONS after you have read records. The block writes a record
only while S_PROD - S_CONS < 2^S_SIZE, modulo 2^32, except after an S_CONS
written ahead of S_PROD (see below). A full ring holds completions back,
and nothing is dropped. A record is written only after every write of its job
has received its write response, so the data are in memory when the record
is.

Bit 31 of each record, PHASE, is the inverse of bit S_SIZE of the record's
index. Records of the first pass over the ring have PHASE 1, those of the
second pass PHASE 0, and so on. If you clear the ring to zero before the first
RUN, a record is new when its PHASE equals the inverse of bit S_SIZE of the
index that you expect next, and you can find new records by polling memory
without reading S_PROD.

If the write of a record gets SLVERR or DECERR, S_PROD still advances and the
ERROR cause is set.

S_CONS takes any value you write. A value ahead of S_PROD, which makes
S_PROD - S_CONS (modulo 2^32) 2^31 or more, counts as room, so records go on
being written and S_PROD advances as usual. Those records land in entries
that you have declared read. A value more than 2^S_SIZE behind S_PROD counts
as a full ring, and records wait until you write a value in range.

Interrupt
---------

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. It is a
level output of the clock domain.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - bit
     - cause
     - set when
   * - 0
     - RECORD
     - a record is written for a descriptor with its IRQ flag set
   * - 1
     - ERROR
     - a record is written with a status other than OK, or a record write
       gets an error response
   * - 2
     - STOPPED
     - a queue goes to PAUSED at the end of a drain or an abort, or after a
       descriptor fetch error
   * - 3
     - RING_FULL
     - a record is ready and the status ring is full

A cause that is set in the same cycle as your write clears it stays set.
RING_FULL is set in every cycle in which a record waits on a full ring, so a
clear while the record still waits does not stay clear. Make room in the ring
before you clear it.

Job descriptor
--------------

A descriptor is 64 bytes, read as one beat. Bits are numbered in the
little-endian beat, so bit b is bit b mod 8 of byte b/8. Fields not listed are
reserved: write zero, the block ignores them.

.. list-table:: Descriptor fields
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 7:0
     - OPCODE
     - 0x01 KS, 0x02 ROT, 0x03 PARAM_LOAD
   * - 10:8
     - SLOT
     - parameter slot
   * - 19:16
     - KEYSET
     - key set index (the first of R for ROT)
   * - 23:20
     - ROTS
     - R, rotations of a ROT job (1 to 8). Ignored by KS.
   * - 29:24
     - LEVEL
     - level l. The job works on limbs 0 to l.
   * - 32
     - RESCALE
     - fuse the rescale by q_l
   * - 33
     - ADD_C1
     - KS only: add the switched c1 part into c1
   * - 34
     - FENCE
     - hold the launch until every older job of the queue has finished
       write-back
   * - 35
     - IRQ
     - set the RECORD cause when the record is written
   * - 127:64
     - INPUT
     - input polynomial (KS: d2 or c1, ROT: c1), l+1 limbs. PARAM_LOAD: image
       address.
   * - 191:128
     - C0
     - c0, l+1 limbs
   * - 255:192
     - C1
     - c1, l+1 limbs, read only by KS with ADD_C1
   * - 319:256
     - DEST
     - destination of (c0', c1')
   * - 383:320
     - STRIDE
     - ROT: distance between the outputs of successive rotations. Ignored by
       KS.
   * - 415:384
     - HOST_TAG
     - copied into the record

A PARAM_LOAD uses OPCODE, SLOT, IRQ, the image address and HOST_TAG and
ignores the rest.

KS job
~~~~~~

A KS job reads the input, c0 and, with ADD_C1, c1. It switches the input with
the key set named by KEYSET and adds the result into (c0, c1). Let
out_limbs = l when RESCALE is set and l+1 otherwise. The job writes c0' at
DEST and c1' at DEST + out_limbs*4.5N bytes, out_limbs limbs each. With
ADD_C1 set, c1' is c1 plus the switched c1 part. With ADD_C1 clear, c1 is not
read and c1' is the switched c1 part alone. c0 is always read and added. The
exact result, including the rescale, is given in the Arithmetic guide, section
Job results.

A relinearization passes d2 as INPUT with ADD_C1 set. A key switch of a
ciphertext (c0, c1) passes c1 as INPUT with ADD_C1 clear.

A job writes its destination only after every read of the job has completed
with OKAY. A KS job may therefore write over its own input, c0 or c1.

ROT job (KSR build)
~~~~~~~~~~~~~~~~~~~

A ROT job applies R rotations to the ciphertext (c0, c1) with c1 at INPUT
and c0 at C0. Rotation r (0 to R-1) uses key set KEYSET + r and its Galois
element. The ModUp of c1 is shared by all rotations. Output r is written like
a KS output with ADD_C1 clear, at DEST + r*STRIDE. RESCALE applies to every
output. ADD_C1 and C1 are ignored.

The exact outputs are given in the Arithmetic guide, sections Job results and
Automorphisms. Each rotation's output is written as soon as that rotation's own reads
(c0, c1 and its key b limbs) have completed, so later rotations read c0 and
c1 after earlier outputs are written. When R > 1, an output range that
overlaps the input or c0 range is therefore rejected with OVERLAP. Output
ranges that overlap each other give an undefined result.

Launch checks
~~~~~~~~~~~~~

A KS or ROT descriptor is checked at launch in the order below. The first
failing check ends it with its status, without any memory access. The key set
values are those of the slot's active image at launch.

.. list-table:: Launch checks
   :header-rows: 1

   * - order
     - check
     - status
   * - 1
     - OPCODE is not 0x01, 0x02 or 0x03
     - BAD_OPCODE
   * - 2
     - ROT in a KS build
     - UNSUPPORTED
   * - 3
     - SLOT has no active image
     - BAD_SLOT
   * - 4
     - the key set KEYSET has dnum = 0
     - BAD_KEYSET
   * - 5
     - ROT only: R outside 1 to 8, or KEYSET + R > 16
     - BAD_ROTS
   * - 6
     - l > L (the image's Q count minus one), l > l_max of key set KEYSET,
       or l = 0 with RESCALE
     - BAD_LEVEL
   * - 7
     - ceil((l+1)/dnum) differs from ceil((l_max+1)/dnum) for key set
       KEYSET, or (ROT) any of the R key sets differs from the first in dnum
       or l_max
     - BAD_PARTITION
   * - 8
     - ROT with R > 1 and an output range overlapping the input or c0 range
     - OVERLAP
   * - 9
     - footprint F*N/256 > 12*SPAD_ROWS
     - TOO_LARGE

The key set builds its key for the digit partition of its own l_max, with
digits of alpha = ceil((l_max+1)/dnum) limbs. A job whose own alpha differs
would combine its limbs with the wrong gadget factors and decrypt to noise
with good status, so it is rejected. For the same reason every key set of a
ROT job must share dnum and l_max.

The footprint F, in limbs, is

F = 3(l+1) + 2*alpha + 3K + 5 for a KS job, and

F = (l+1) + 2*alpha + 2*(l+1+K) + K + 7 for a ROT job,

with alpha = ceil((l+1)/dnum) and K the image's P count. A job that passes
every check always fits in the empty scratchpad and never waits for space
forever. The ROT figure is the smallest way to run a rotation job, with one
accumulator pair and the ModUp repeated for every rotation. When the
scratchpad has room, the block keeps the extended digits across rotations and
uses a second accumulator pair, which changes only the job's duration, never
its outputs.

For the overlap check, a range is [A, A + n*4.5N) with n = l+1 for the input
and c0 and n = 2*out_limbs for an output.

Ordering and hazards
--------------------

Jobs of one queue may run at the same time, and their records are written in
descriptor order. Two jobs of one queue that share an address (one writes
what the other reads or writes) must be separated by FENCE on the younger
one. FENCE holds the launch until every older job of its queue has finished
write-back. Without it the outcome is undefined. Jobs on different queues
that share an address give an undefined outcome. A queue's records are
written in descriptor order whatever the jobs' lengths.

Memory that a job or load reads (its inputs, key b-halves, the image) must not
change between the descriptor's launch and its record, or the result is
undefined.

A PARAM_LOAD is launched only when its queue has no job in flight, and the
queue's next descriptor waits for the load's record. For this rule a job is in
flight from its launch until its record is ready, the END time of the record.
The load may launch before that record has been written to the ring. A load therefore sees
every older job of its queue finished, and every younger job of its queue
uses the result.

Parameter slots
---------------

Each of the eight slots has two images, one active and one inactive. A
PARAM_LOAD reads a 33,280-byte image into the slot's inactive image, checks
its CRC and legality and then commits: the loaded image becomes the active
one and the slot's generation increments by one (the first commit after reset
gives generation 1). A failing load leaves the active image and the
generation untouched.

A job takes a reference on its slot's active image at launch and keeps it
until its record, so it uses one image throughout. Its record carries that
image's generation. A launch in the same cycle as a commit of its slot gets
the old image. A load writes the inactive image only once that image has no
references. Until then it is parked (P_STATE bit 3). Two loads to one slot,
from two queues, run one at a time: the second is parked until the first has
committed or failed, then loads into the slot's then-inactive image once that
image has no references. A parked or running load never holds back other
queues' jobs.

Parameter image
~~~~~~~~~~~~~~~

An image is 520 beats of 64 bytes, read as 33,280 bytes from a 4 KiB aligned
address. Bits are numbered in the little-endian beat as for descriptors, and
every multi-byte value is little-endian. Beat b starts at byte 64*b. Let
NQ = L+1 be the Q count and NP = K the P count. Basis index m runs over the Q
primes (0 to L) and then the P primes (L+1 to L+K).

.. list-table:: Image layout
   :header-rows: 1

   * - beats
     - bits
     - field
   * - 0
     - 31:0
     - magic, 0x53504247 ("GBPS")
   * - 0
     - 39:32
     - version, 0x01
   * - 0
     - 47:40
     - log2 N
   * - 0
     - 55:48
     - NQ
   * - 0
     - 63:56
     - NP
   * - 1 + m
     - 63:0
     - q_m
   * - 1 + m
     - 127:64
     - mu_m = floor(2^72 / q_m)
   * - 1 + m
     - 191:128
     - psi_m, a primitive 2N-th root of unity mod q_m
   * - 1 + m
     - 255:192
     - psi_m^-1 mod q_m
   * - 1 + m
     - 511:256
     - seed_m, 32 bytes, for the key a-halves of basis limb m
   * - 61 to 510
     - all
     - table of 8-byte entries, entry (k, t) = [q_k^-1] mod q_t at byte
       61*64 + 8*(60k + t)
   * - 511 to 518
     - all
     - key directory, 16 entries of 32 bytes, entry e at byte 511*64 + 32e
   * - 519
     - 511:480
     - CRC-32 of bytes 0 to 33,275

.. list-table:: Key directory entry
   :header-rows: 1

   * - bits of the entry
     - field
     - meaning
   * - 7:0
     - DNUM
     - digits of the key, 0 means the entry is unused
   * - 15:8
     - LMAX
     - highest level the key serves
   * - 63:32
     - GALOIS
     - Galois element k of a rotation key. It must be odd and below 2N in
       every used entry, so a key that serves only KS jobs can give 1. KS
       ignores it.
   * - 127:64
     - BBASE
     - base address of the key b-half, 4 KiB aligned

Prime beats of unused basis indices (m >= NQ + NP), table entries with k = t
or with an index outside the basis, and reserved bits are ignored, but they
are covered by the CRC. The CRC is the CRC-32 of zlib (IEEE polynomial,
reflected, initial value and final XOR 0xFFFFFFFF) over every byte before the
trailer's CRC field, stored little-endian in bytes 60 to 63 of beat 519.

Image checks
~~~~~~~~~~~~

A read error on the image ends the load with PARAM_READ. Otherwise a CRC
mismatch ends it with PARAM_CRC. Otherwise the legality checks below run, and
a load with any failing check ends with PARAM_ILLEGAL and the lowest failing
code in bits 7:0 of the record's detail word (the other bits are zero).

.. list-table:: Legality checks
   :header-rows: 1

   * - code
     - name
     - fails when
   * - 0x01
     - MAGIC
     - the magic or the version is wrong
   * - 0x02
     - LOGN
     - log2 N is outside 12 to 16
   * - 0x03
     - COUNTS
     - NQ is outside 1 to 48 or NP is outside 1 to 12
   * - 0x04
     - Q_RANGE
     - some q_m is not in 2^35 < q_m < 2^36
   * - 0x05
     - Q_MOD
     - some q_m is not 1 mod 2N
   * - 0x06
     - BARRETT
     - some mu_m is not floor(2^72 / q_m)
   * - 0x07
     - PSI
     - some psi_m is not below q_m, or psi_m^N mod q_m is not q_m - 1
   * - 0x08
     - PSI_INV
     - some psi_m^-1 is not below q_m, or psi_m * psi_m^-1 mod q_m is not 1
   * - 0x09
     - TABLE
     - for some k != t in the basis, entry (k, t) is not below q_t, or
       entry(k, t) * q_k mod q_t is not 1
   * - 0x0A
     - KEYDIR
     - some entry with DNUM != 0 has DNUM > 6, LMAX > L,
       ceil((LMAX+1)/DNUM) > K, or a GALOIS that is even or not below 2N

Primality is not checked. Distinct primes follow from the table check.
Because K is at most 12, a key set with dnum = 1 serves levels up to 11 and
one with dnum = 2 levels up to 23.

Memory layout
-------------

A limb of ring degree N is N coefficients of 36 bits, packed densely:
128 coefficients fill 9 beats of 512 bits, and coefficient c lies at bit 36c
of the limb, little-endian, coefficient 0 at bit 0. A limb takes 4.5N bytes
(N/128 groups of 9 beats). Coefficients are fully reduced, in [0, q). The
order of coefficients in NTT form is given in the Arithmetic guide, section
Number-theoretic transform.

A polynomial of n limbs lies at consecutive limb addresses in basis order:
limb i at A + i*4.5N.

Key set s (entry s of the key directory) stores its b-half for every digit j
(0 to dnum-1) and every basis limb m (0 to L+K), limb (j, m) at
BBASE + (j*(L+1+K) + m)*4.5N. A job at level l reads the limbs m = 0 to l and
m = L+1 to L+K of the digits it uses. The a-halves are not in memory. The
block expands limb (j, m) of key set s from SHAKE128 of the 34 bytes
seed_m || s || j, as the Arithmetic guide specifies in section Key a-halves.
How the host builds the b-halves is given in its section Key b-halves.

Every base address (INPUT, C0, C1, DEST, STRIDE, BBASE and the image
address) must be 4 KiB aligned, and the block ignores their low 12 bits.
Ring bases must be 64-byte aligned. Because a limb is a multiple of 1 KiB for
N >= 2^12, every burst starts 1 KiB aligned and never crosses a 4 KiB
boundary.

AXI masters
-----------

Every burst on the three masters is INCR (``axburst`` = 2'b01) with
``axsize`` = 3'b110 (64 bytes) and 1 to 16 beats (``axlen`` 0 to 15), and no
burst crosses a 4 KiB boundary. ``axcache`` is 4'b0011 and ``axprot`` is
3'b000 on every request. Every write beat has all 64 strobes set. Limb
transfers use 16-beat bursts, descriptor fetches and status records one beat,
and an image read ends with an 8-beat burst.

Each port keeps up to 32 read bursts outstanding, and the ciphertext port
also up to 32 write bursts. The block may use any ID. The far end must follow
the AXI4 ordering rules: responses with one ID in request order, responses
with different IDs in any order, and read beats of different IDs may be
interleaved. Write data follows the order of the write addresses, and a write
beat may come before its address. The block accepts every R and B transfer
without depending on any other channel. BREADY is high outside reset. RREADY
of a port is low only while the port's read line buffer is full, and it rises
again when the buffer has written a line into the scratchpad, which grants the
write within its bound (Scratchpad, Arbitration and the grant bound). No
fixed number of cycles is given for it, because a full buffer can wait for
several such writes.

The ciphertext port carries input, c0 and c1 reads, destination writes,
descriptor fetches, status records and image reads. The key ports carry key
b-half reads only. Which key port reads which limb is free.

Job status
----------

.. list-table:: Status record
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 7:0
     - STATUS
     - status code
   * - 9:8
     - QUEUE
     - queue of the descriptor
   * - 12:10
     - SLOT
     - SLOT field of the descriptor
   * - 23:16
     - OPCODE
     - OPCODE field of the descriptor
   * - 27:24
     - ROTS_DONE
     - ROT: outputs written whole. 0 for every other record.
   * - 31
     - PHASE
     - see Status ring
   * - 63:32
     - HOST_TAG
     - HOST_TAG field of the descriptor
   * - 95:64
     - GEN
     - generation of the image the job used, the new generation of a
       committed load, the unchanged generation of a failed load, 0 for
       BAD_OPCODE, UNSUPPORTED, BAD_SLOT and DESC_ERROR
   * - 127:96
     - DETAIL
     - see the table of status codes
   * - 191:128
     - START
     - CYCLE value at launch
   * - 255:192
     - END
     - CYCLE value when the record was ready to be written
   * - 287:256
     - DESC_INDEX
     - index of the descriptor in its queue

Other bits are zero. DETAIL is zero for every status whose row in the table
of status codes does not define it. A DESC_ERROR record has OPCODE, SLOT and
HOST_TAG zero.

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - name
     - outcome
   * - 0x00
     - OK
     - the job or load finished
   * - 0x01
     - ABORTED
     - the queue was aborted. The destination is undefined, except that
       ROTS_DONE of a ROT job counts the outputs written whole before the
       abort, as for MEM_ERROR.
   * - 0x02
     - MEM_ERROR
     - a read of input, c0, c1 or a key got SLVERR or DECERR. KS: nothing is
       written to the destination. ROT: the outputs of the rotation whose read
       failed and of later rotations are not written, and ROTS_DONE counts the
       earlier ones, which are written whole. DETAIL bits 1:0 give the
       response and bits 3:2 the port (0 ciphertext, 1 key 0, 2 key 1) of the
       first error seen; with several errors the choice among them is free.
   * - 0x03
     - WRITE_ERROR
     - a write-back got SLVERR or DECERR. The destination may be partly
       written. ROT: ROTS_DONE counts the outputs before the failing one;
       whether later outputs are written is free. DETAIL as for MEM_ERROR.
   * - 0x04
     - BAD_OPCODE
     - launch check 1
   * - 0x05
     - BAD_SLOT
     - launch check 3
   * - 0x06
     - BAD_KEYSET
     - launch check 4
   * - 0x07
     - BAD_LEVEL
     - launch check 6
   * - 0x08
     - BAD_ROTS
     - launch check 5
   * - 0x09
     - UNSUPPORTED
     - launch check 2
   * - 0x0A
     - TOO_LARGE
     - launch check 9
   * - 0x0B
     - DESC_ERROR
     - the descriptor fetch got SLVERR or DECERR. DETAIL as for MEM_ERROR.
       The queue pauses.
   * - 0x0C
     - PARAM_CRC
     - the image CRC does not match
   * - 0x0D
     - PARAM_ILLEGAL
     - a legality check failed, DETAIL bits 7:0 give its code
   * - 0x0E
     - PARAM_READ
     - the image read got SLVERR or DECERR. DETAIL as for MEM_ERROR.
   * - 0x0F
     - BAD_PARTITION
     - launch check 7
   * - 0x10
     - OVERLAP
     - launch check 8

Launch rejections have DETAIL zero and START equal to END. Every job that
fails or is aborted releases its scratchpad region and its slot reference
before its record is written. A PARAM_LOAD that fails keeps the old image and
generation.
