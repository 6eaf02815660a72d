Command and parameter units
===========================

gb_cmd is the block's control port. It holds the registers, fetches job
descriptors from the four queue rings in host memory, launches them and
writes one record per descriptor to the status ring. gb_param holds the
eight parameter slots, loads and checks parameter images, and answers the
constant reads of gb_seq and gb_bconv. The register map, the descriptor and
record layouts and the image format are given in the interface specification,
and the signals between units in the microarchitecture guide.

Command unit
------------

gb_cmd is split into three modules.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``gb_cmd``
     - AXI4-Lite slave, register decode, counters, interrupt, descriptor
       fetch arbiter, launch arbiter, record arbiter
   * - ``gb_cmd_queue``
     - one per queue: ring registers, queue state, the prefetched descriptor,
       the pending fetch error and the queue's own record
   * - ``gb_cmd_stat``
     - status ring registers and the record writer

The slave takes one write and one read at a time. A write is performed in the
cycle after both its address and its data have been taken, and the response
follows one cycle later. A read is answered one cycle after its address is
taken. Every READY, VALID and ``irq`` output is forced low while ``rst_n`` is
low, so the first access in the cycle after reset completes normally.

Each queue prefetches the descriptor at ``Q_CONS`` when it is RUNNING, or
DRAINING below its target, and ``Q_PROD`` differs from ``Q_CONS``. One fetch
is outstanding at a time on the descriptor client, and the fetch arbiter
serves the queues round robin. The launch arbiter also runs round robin over
the queues whose descriptor may leave the ring, and it keeps offering the
same descriptor until it is taken. A queue may launch when:

.. list-table::
   :header-rows: 1

   * - opcode
     - condition
     - destination
   * - KS, ROT
     - ``ctx_free``, and ``queue_busy`` low if FENCE is set
     - gb_seq (``job_*``)
   * - PARAM_LOAD
     - ``queue_busy`` low
     - gb_param (``load_*``)
   * - any other
     - ``queue_busy`` low
     - a BAD_OPCODE record from the queue itself

``Q_CONS`` advances in the launch cycle. A PARAM_LOAD, a BAD_OPCODE and a
DESC_ERROR each occupy the queue's own record register, and the queue
launches nothing else until that record has been written. The register is
released by the write response of the record, not when the record stage takes
it, so a second PARAM_LOAD on the queue never starts while the first one's
record is still on its way to the ring. This keeps every queue's records in
descriptor order without a per-queue reorder buffer. A
PARAM_LOAD record takes STATUS, DETAIL and GEN from ``load_done_*`` and its
other fields from the descriptor. START is the cycle of the launch and END
the cycle of ``load_done_valid``. A BAD_OPCODE or DESC_ERROR record has START
equal to END.

A descriptor fetch that returns SLVERR or DECERR pauses the queue at once,
sets FETCH_ERROR and the STOPPED cause, and leaves ``Q_CONS`` where it is.
The DESC_ERROR record is built when the queue has no job in flight, so it
follows the records of the jobs launched before it.

Records from gb_seq and the four own record registers are served round robin
into a single record stage. The pointer runs over five sources (queues 0 to 3,
then gb_seq), so every waiting source is served before any other source is
served twice. The stage writes its record through the status
client while ``S_PROD - S_CONS`` is below the ring size, sets PHASE to the
inverse of bit ``S_SIZE`` of ``S_PROD`` at that moment, and advances
``S_PROD`` when the write response arrives. ``cpl_ready`` is low while the
stage is occupied, so a full ring holds completions back in gb_seq.

Queue control
~~~~~~~~~~~~~

The queue states and their commands follow the interface specification. The
points below are specific to this implementation.

* ABORT pulses ``abort_valid`` in the cycle after the register write and
  drops the prefetched descriptor. A fetch that is still outstanding has its
  response discarded. The pulse goes to gb_seq and to gb_param, which cancels
  the queue's PARAM_LOAD if it has not committed.
* ABORTING ends when ``queue_busy`` is low, no fetch is outstanding, the
  queue has no own record or pending fetch error, and the record stage holds
  no record of the queue. The check starts one cycle after the abort, so a
  job taken in the same cycle as the register write is seen as busy.
* A PARAM_LOAD keeps the queue's own record register waiting until
  ``load_done_valid``, so an abort completes only after the load's record
  (OK, a failure code or ABORTED) has been written.
* A drain completes under the same conditions once ``Q_CONS`` equals the
  latched target.
* ``gb_cmd_stat`` treats the ring as full while ``S_PROD - S_CONS`` is at
  least the ring size and its bit 31 is clear. Bit 31 set means that S_CONS
  was written ahead of S_PROD, which counts as room.

Parameter unit
--------------

gb_param is split into five modules.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``gb_param_ctrl``
     - pending loads, load scheduling, cancellation on abort, active image,
       generation and reference counts of every slot, ``acq_*``, ``rel_*``
       and ``slot_state``
   * - ``gb_param_load``
     - image client, CRC-32, field checks on the arriving beats, image writes
   * - ``gb_param_check``
     - Barrett, root and table checks, derived constants, one ``gb_modmul``
   * - ``gb_param_store``
     - image RAMs and the two constant read ports
   * - ``gb_crc32``
     - CRC-32 of one block of bytes, combinational

Each slot has five 1R1W RAMs that hold both of its images: prime records
(q, mu, psi and psi^-1, 145 bits), seeds with the header in word 63 (256
bits), the pairwise table at eight entries per word (288 bits), the key
directory at two entries per word (512 bits) and the derived constants (36
bits, ``[P^-1] mod q_i`` at index i and ``[P] mod q_i`` at 64 + i).

Load sequence
~~~~~~~~~~~~~

gb_param accepts one load per queue. ``gb_param_ctrl`` keeps each accepted
load pending and starts one at a time, round robin over the queues, choosing
only loads whose slot has no references on its inactive image. A load that
cannot start is parked and never holds back the others. The target image is
fixed at the start as the inverse of the slot's active index.

#. The image is requested as one read of ``GB_IMG_BEATS`` beats from the
   address with its low 12 bits cleared.
#. Every beat is registered once, added to the CRC, written to the target
   image and checked field by field: the header, the range, modulus and
   upper bits of each used prime record, the upper bits of each used table
   entry and every key directory entry.
#. After the trailer the load ends with PARAM_READ if any beat had an error
   response, otherwise with PARAM_CRC on a mismatch. Otherwise the checker
   runs.
#. The checker walks the used primes and the used table entries from its own
   copy of the prime records and from the table RAM. It issues one modular
   multiplication per cycle and drains the multiplier where a result is read
   back.
#. If no check failed, the checker forms the two derived constants of every
   Q prime as running products over the P primes and writes them to the
   target image.
#. ``gb_param_ctrl`` commits: it writes the target index as the slot's
   active image, increments the generation and reports ``load_done``.

A failing load reports its cause and changes neither the active image nor the
generation. The image it wrote is the inactive one, which has no references.

Aborts
~~~~~~

``gb_param_ctrl`` registers ``abort_valid`` and ``abort_queue``, and the abort
takes effect in the next cycle. The queue's load is cancelled there if it is
parked, or if it is running and the loader does not finish in that cycle. A
running load that finishes in that cycle keeps its own outcome, so a commit in
that cycle wins over the abort. A load accepted in the cycle of
``abort_valid`` is cancelled as well.

A cancelled load is reported with ``load_done_valid``, status ABORTED, DETAIL
zero and the slot's generation at that moment. Every accepted load therefore
gets exactly one ``load_done_valid``. A parked load is reported as soon as
the abort takes effect. A running load is reported two cycles after the first
cycle after the cancel in which the loader and the checker are both idle.
Each report takes the first cycle in which no finishing load is reported and
no lower queue's record is due, so each figure below grows by one cycle for
every other record that takes its cycle.

.. list-table::
   :header-rows: 1

   * - cancelled load
     - ``load_done_valid``
   * - parked
     - three cycles after ``abort_valid``
   * - running, image request not yet taken
     - four cycles after ``abort_valid``
   * - running, during the image read
     - three cycles after ``img_busy`` falls
   * - running, during the checks
     - two cycles after the checker has drained its multiplications

A cancelled running load stops in both stages at once:

* ``gb_param_load`` withdraws an image request that has not been taken, and
  gb_dma does not take a request offered in the cycle of the cancel. During
  the read, the cancel pulse goes to gb_dma as ``img_cancel``, and gb_dma
  stops issuing the image bursts and discards the beats of those still
  outstanding (DMA chapter, Ordering). ``gb_param_load`` drops a beat
  that arrives in the cycle of the cancel without a RAM write, a CRC update
  or a field check, reports no result, and returns to idle once ``img_busy``
  is low. It does not wait for the rest of the image.
* ``gb_param_check`` stops issuing, waits until its multiplications and the
  Barrett pipeline are empty, and returns to idle without a result.

``abort_valid`` rises in the cycle in which BVALID of the ABORT write rises,
and the cancel pulse follows one cycle later, so no image burst of the
cancelled load appears on ``m_ct`` later than two cycles after that BVALID.
Because the record waits for ``img_busy`` to fall, every image burst of the
load has returned its last beat before the ABORTED record is written, and you
may reuse the image memory from then on.

The slot is free for the next load in the cycle after the cancel, and
``slot_state`` shows it neither running nor parked. The next load starts when
both the loader and the checker are idle, so it waits for the end of the
cancelled read or for the multiplications in flight. The target image of the
cancelled load is the inactive one, which no job can reference, so the partial
contents it holds are never read.

Check order
~~~~~~~~~~~

The checks run in the order below. A later step never clears a flag raised by
an earlier one, and the load reports the lowest legality code among all
raised flags.

.. list-table::
   :header-rows: 1

   * - step
     - checks
     - codes
   * - arrival of beat 0
     - magic and version, log N, NQ and NP
     - MAGIC, LOGN, COUNTS
   * - arrival of each prime beat
     - 2^35 < q < 2^36, q = 1 mod 2N, upper bits of mu, psi < q, psi^-1 < q
     - Q_RANGE, Q_MOD, BARRETT, PSI, PSI_INV
   * - arrival of each table beat
     - upper bits of each used entry
     - TABLE
   * - arrival of each key directory beat
     - DNUM, LMAX, ceil((LMAX+1)/DNUM) <= K as LMAX < K*DNUM, GALOIS
     - KEYDIR
   * - Barrett pass
     - ``2^72 - mu*q`` in [0, q), by a pipelined 37x36 multiplier
     - BARRETT
   * - log N squaring rounds
     - psi^N = q - 1
     - PSI
   * - inverse pass
     - psi * psi^-1 = 1
     - PSI_INV
   * - table pass
     - entry (k, t) below q_t, and entry (k, t) * (q_k mod q_t) = 1 mod q_t
     - TABLE

A header failure skips the arithmetic passes. A multiplication is issued only
when its modulus passed the range and Barrett checks and its operands are
below the modulus, so the multiplier never sees inputs outside its contract.

Measured load times (``make test-param``), from ``load_valid`` to
``load_done_valid`` with 20 % idle beats and a latency of 4 to 24 cycles per
burst on the image client:

.. list-table::
   :header-rows: 1

   * - image
     - cycles
   * - N = 2^12, 3 Q and 2 P primes
     - 999
   * - N = 2^16, 48 Q and 12 P primes
     - 7,006

References
~~~~~~~~~~

``acq_valid`` takes a reference on the slot's active image and the answer is
registered from the state before the cycle's commit, so an acquire in the
commit cycle gets the old image and generation. Its count is updated at the
same clock edge as the commit, and a load starts only from registered counts,
so the next load to the slot sees that reference. ``rel_valid`` drops one
reference. An acquire and a release of the same image in one cycle cancel.

Constant reads
~~~~~~~~~~~~~~

Each read port request names a slot, an image, a kind and two indices. It
maps to one RAM of that slot. The RAM is read in the cycle of acceptance and
the answer is selected and registered in the next, so the response follows
exactly ``GB_PRD_LAT`` (2) cycles after acceptance. Two requests conflict only
when they name the same slot and the same RAM. The checker's table reads
compete as a third requester. Priority rotates among the three every cycle,
so a request waits at most two cycles. A HEADER read returns the low 64 bits
of beat 0 with the header fields at their image positions.

Synthesis
---------

``make synth-cmd`` and ``make synth-param`` synthesize each unit at full size
and time it at the slow corner against the 2,778 ps clock after pre-placement
buffering, with ideal wires and clock. gb_param is synthesized with
``gb_crc32`` and its one ``gb_modmul``. No path misses.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (µm²)
     - flip-flops
     - RAM macros
     - worst setup slack
     - measured by
   * - gb_cmd
     - 28,542
     - 3,898
     - 4,666
     - 0
     - +369.3 ps
     - ``make synth-cmd``
   * - gb_param
     - 126,102
     - 130,370
     - 3,877
     - 492
     - +517.1 ps
     - ``make synth-param``

The 492 macros of gb_param are 393 ``fakeregfile_128x64``, 96
``fakeregfile_32x46`` and 3 ``fakeregfile_64x64``, about 117,000 µm² of its
area. Nearly all of them hold the image RAMs of the eight slots.

The worst path of gb_cmd runs from the ``queue_busy`` input through the
launch arbiter to ``load_addr``, inside the 40 % of the clock that the two
port budgets leave. The worst path of gb_param runs from the read data of the
checker's prime-record RAM into the first partial products of its
``gb_modmul``. The synthesis of gb_param peaked at 0.69 GB of memory, and
that of gb_cmd at 0.37 GB.

Verification
------------

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
     - result
   * - ``make test-cmd``
     - register access and responses, four-queue traffic with random
       ``ctx_free`` and completions out of order across queues, full status
       ring, pause, drain with a doorbell during the drain, abort, fetch
       error and retry, reset in mid-traffic, an abort written 0 to 39
       cycles after the doorbells of its own queue and another queue, an
       abort of a queue with a parked PARAM_LOAD, an abort written 0 to 39
       cycles after a PARAM_LOAD so that it lands before, at and after the
       load's done, a slot handed to another queue after an abort of its
       parked load, and two PARAM_LOADs back to back on one queue (one slot
       and two slots, record writes of 2 and 200 cycles, and a full ring
       that holds the first record back). On queue 3 it adds a descriptor
       fetch error after a PARAM_LOAD, swept over 40 load durations so that
       the load's done lands before and after the error, a fetch error after
       a KS job and after a BAD_OPCODE, an abort swept over a fetch error
       behind a running load, and a second fetch error on the same index
       after RUN. Then a DRAIN while Q_SIZE or S_SIZE is zero, a doorbell
       while the queue is aborting, S_CONS written ahead of S_PROD and more
       than a ring behind it, and a reset with a write response, a write address and read
       data in flight, each followed by an access in the first cycle after
       the reset. ``gb_axil_chk`` and ``gb_cmd_chk`` are bound. Every launch
       is checked to wait for the record of its queue's last load.
     - 10,716 checks passed, 903 records checked
   * - ``make test-param``
     - legal images from a Python generator (Miller-Rabin primes, zlib CRC), every
       legality code, CRC mismatch, read error, two loads to one slot from two
       queues, a load parked behind a reference, an acquire in the commit
       cycle, contended constant reads, reset in mid-load, an abort of a
       parked load, an abort of a running load before its read is taken,
       at five beats, in each of the five cycles after the last beat and at
       two points of the checks, a load cancelled in the cycle of its image
       request (taken in that cycle or left waiting), in mid-read at six
       points with up to 32 bursts outstanding and at eight points of the
       checks, each followed by the next load, an abort swept from
       12 cycles before to 2 cycles after the commit, and a slot handed to
       another queue after an abort of its parked load, on an image client
       that models ``img_busy`` and ``img_cancel`` as the DMA chapter states
       them, with ``gb_param_chk`` bound
     - 14,526 checks passed, 5,917 constants compared
   * - ``make formal-param``
     - ``gb_param_ctrl`` with 2 queues, 2 slots, 2-bit reference counts,
       4-bit generations, two job contexts and a loader that may look idle
       for a cycle while it runs, stops at a cancel and then drains for any
       number of cycles, by ``abc pdr``
     - unbounded proof: no mixed generation, no reference-count underflow,
       every accepted load done exactly once, a committed load active with
       the next generation at its done, a free load started whenever the
       loader is idle, an aborted load reported within four cycles, not
       counting the wait of a cancelled running load for its loader, that load
       reported only after its loader was idle in a cycle after the cancel,
       ABORTED only after an abort and with the slot's generation, and a
       cancelled load never started or committed afterwards
   * - ``make formal-cmd``
     - ``gb_cmd`` with four queues and a sequencer of two contexts that
       retires in order within a queue, by k-induction at depth 4
     - unbounded proof: records of a queue are written in descriptor order,
       every descriptor that left the ring is held in exactly one place
       until its record is written, every accepted fetch error is held in
       exactly one place until its one DESC_ERROR record is written, the
       record arbiter serves a source whenever one waits, a queue launches
       nothing while its load's record is unwritten, and an abort completes
       only after the queue's load is done and recorded

The expected values of both testbenches come from their own reference code,
written from the interface specification. ``gb_param_chk`` also carries the
cover point ``c_acquire_at_commit``, a launch on the slot of a commit in the
same cycle, and ``c_cancel_reading`` and ``c_cancel_request``, a cancel
during the image read and in the cycle of the image request.
``make test-param`` is built without coverage. Both testbenches call
``final()`` before they exit, so the build of ``make coverage`` writes their
coverage data, and there ``c_acquire_at_commit`` is hit once, in the case of an
acquire in the commit cycle. A coverage build of ``make test-param`` hits
``c_cancel_reading`` 10 times and ``c_cancel_request`` 3 times. These three
points are not in the test plan of the Verification chapter. The proofs use
immediate assertions over auxiliary state, and ``gb_param_chk`` and
``gb_cmd_chk`` carry the same properties as clocked assertions for
simulation.

``make coverage`` merges these unit tests with the quick top-level suite of
both builds. It measured 97.3 % of lines and 97.1 % of branches in gb_cmd,
and 94.5 % of lines and 97.4 % of branches in gb_param, against 90 %.
