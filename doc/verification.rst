Verification
============

The testbenches check Goby-FHE against one transaction-level reference
model, written from the interface specification in C++ (``dv/model``). Every expected value
in a test comes from that model or from an independent implementation:
Python integers for the CRT checks of the arithmetic, ``hashlib.shake_128``
for key expansion and ``zlib.crc32`` for the parameter-image CRC. No expected
value is taken from the design.

Testbenches
-----------

The hardest units have a testbench of their own, and the whole block is run
through a top-level harness. Every simulation is a Verilator build with the
bound checkers of ``rtl/sva`` enabled.

.. list-table::
   :header-rows: 1

   * - level
     - what it contains
     - make target
   * - reference model
     - self-checks of the model, and a Python-integer check of the CRT error
       of ``c0' + c1'*s`` against the stated bound
     - ``test-model``, ``test-model-long``
   * - unit testbenches
     - C++ testbenches of gb_modmul, gb_ntt, gb_bconv, gb_kmac, gb_mdown,
       gb_spad, gb_kexp, gb_dma, gb_cmd, gb_param, gb_seq and gb_auto, each
       with random grant delays or memory latency on its ports
     - ``test-UNIT``
   * - top-level harness
     - a C++ harness around gb_top that drives the AXI4-Lite port and three
       AXI memory models with random latency, backpressure and injected
       SLVERR and DECERR responses, and compares every record and output with
       the model. The quick suite runs on both builds.
     - ``test-top-ks``, ``test-top-ksr`` and the long ``test-top-*`` targets
   * - random soak
     - four queues of KS, relinearization and ROT jobs with parameter loads,
       pauses, drains, aborts, overlapping outputs and AXI errors, each record
       and output checked against the model
     - ``test-top-rand``, ``test-top-rand-long``
   * - port and register probes
     - directed top-level tests of the rules of the Interface chapter that
       the other tests do not reach, each checked against that chapter and
       the model
     - ``test-top-probe``
   * - bound checkers
     - concurrent assertions on the command, scratchpad and AXI ports, the
       FIFOs and the sequencer's invariants, active in every simulation above
     - every simulation
   * - proofs
     - SymbiYosys proofs of gb_param (no mixed generation, no reference-count
       underflow, no lost commit), gb_cmd (record order, nothing lost or
       duplicated) and gb_spad (every grant within the bound)
     - ``formal``
   * - mutants
     - one-line RTL faults drawn across the units, each run on a copy against
       its unit test or the elaboration check (see Mutants)
     - ``mutants``

``make test`` runs the unit testbenches, the model's self-checks, the quick
top-level suite on both builds, the short directed tests of the test plan
(see Coverage) and two seeds of the random soak. CI runs ``make test`` on
coverage builds and also runs the proofs. The long targets run outside CI.

The quick suite of the KS build runs one small key switch at each ring
degree above 2^13, so that ``make test`` reaches every degree on the 4 MiB
scratchpad (3,648 lines). Each image has two Q primes, one P prime and a key
set with dnum = 2 and l_max = 1, because K = 1 allows only one-limb digits.

.. list-table::
   :header-rows: 1

   * - test
     - jobs
     - footprint
   * - ``top_ring_quick_14``
     - N = 2^14, l = 1, with and without RESCALE
     - 16 limbs, 1,024 lines
   * - ``top_ring_quick_15``
     - N = 2^15, l = 1, with and without RESCALE
     - 16 limbs, 2,048 lines
   * - ``top_ring_quick_16``
     - N = 2^16, l = 0 without RESCALE, then l = 1, which must be TOO_LARGE
     - 13 limbs, 3,328 lines (l = 1 needs 4,096)

A limb at N = 2^16 is 256 lines, so l = 0 is the only KS job that fits there,
and it cannot rescale. Every record and output is checked against the model.
With ``make test-top-ks TOP_TESTS=top_ring_quick_14,top_ring_quick_15,top_ring_quick_16``
(seed 1) on commit 3668ab0 the tests took 56,214, 106,616 and 128,531 cycles. Run one at a time
with ``+tests=NAME`` on the binary of that target they took 14, 29 and 32
seconds of CPU time. The KSR build does not list them, because it would
repeat the same jobs.

Checkpoints
-----------

A top-level run that takes many hours can be saved and continued. The build must be made with Verilator's ``--savable`` and with
``GB_TB_SAVABLE`` defined, as ``make test-top-rot-n16-r8`` does. Its run
writes a checkpoint once the test has launched its last job, every
``+checkpoint_minutes`` and on SIGUSR1, and on SIGTERM it writes one and
stops. The design's state is written with ``VerilatedSave``. The harness
writes its own state beside it: the host memory, the outstanding bursts,
random state and counters of the three AXI memory models and of the
AXI4-Lite master, the status ring and queue pointers, the records seen, and
the expected records and outputs. The model itself is not saved, because it
has already computed every expected value when the job is launched.

``+resume=1`` restores ``DIR/latest`` and continues its test. A checkpoint is
accepted only by the binary that wrote it, so a resumed run must not be
preceded by a build. A run resumed at cycle 60,000 of ``top_rot_n16_r8`` and
stopped at cycle 80,000 left the same design state and the same harness
state as a run that went through without a stop.

Rotation jobs with a resident c0
--------------------------------

A rotation job keeps c0 resident only with two accumulator pairs and the
deepest rings. On the 4 MiB scratchpad only the smallest shape gets them:
N = 2^12, l+1 = 1 and K = 1, whose region with c0 resident is 109 limbs
(1,744 lines) against the half of 1,824 lines. ``top_rot_resident`` in the
quick suite of the KSR build runs that shape with R = 2, 3 and 8 and no
RESCALE, compares every output with the model, and fails unless every job
reads c0 once. It also hits the cover point ``c_c0_resident_write``.
``make test-top-resident`` runs the rotation error and abort tests on the
full-scratchpad build (``ksr_full``): ``top_rot_key_error``,
``top_rot_mixed``, ``top_rot_errors``, ``top_rot_key_error_ahead``,
``top_rot_abort``, ``top_rot_abort_ahead`` and ``top_rot_abort_two_ahead``.
On the 4 MiB builds the first six run in ``make test-top-ksr`` without a
resident c0. The last is registered only in the full-scratchpad build.

Each test works out from the buffer plan of the Sequencer chapter whether a
job keeps c0 resident, and counts the job's c0 read beats on the ciphertext
port. A resident c0 is read once, in pass 0. A job that wrote an output must
therefore have read c0 exactly once, and a job that wrote none at most once.
Without residency every pass fetches c0 again, so only a job that wrote two
outputs tells the two plans apart. With ``+expect_resident=1``, which the
target sets, a test fails unless one of its jobs wrote two outputs and read
c0 once.

The abort tests follow the aborted job with a job that fits the scratchpad
only once the aborted job's region has been freed. On the 4 MiB build this
is a KS job at N = 2^13 with l+1 = 12, K = 12 and dnum = 1 (3,232 of 3,648
lines), after an aborted job whose footprint alone is 464 lines. On the full
scratchpad the same aborted job holds 141 limbs (2,256 lines) with c0
resident, and the footprint of every legal job fits beside that. There the
aborted job therefore takes the shape of use case 6 at N = 2^12
(l+1 = 24, K = 8, dnum = 3), whose region with c0 resident is 367 limbs
(5,872 lines), and the later job is the largest KS job (N = 2^16,
l+1 = 48, K = 12, dnum = 4, 53,504 of 58,368 lines). That job would run for
millions of cycles, so the test aborts it once its first input read shows
that it was placed, and the N = 2^13 job then runs whole on another queue.
A test fails when no pair of shapes makes the freed region visible at its
build's ``SPAD_ROWS``.

``top_rot_abort_two_ahead`` aborts that rotation job while its key traffic
runs two passes ahead of its write-back. At this shape a pass reads 96 key b
limbs, a key b limb is fetched only while fewer than 32 limbs are ahead of the
completed key inner products, and the front enters pass r+1 only when every
write of pass r-1 has completed (Sequencer chapter, Rotation jobs). Key set
r+2 therefore arrives during output r only when the write-back of a pass
outlasts the key inner product of the next. The test makes the ciphertext port
accept a write beat in a quarter of the cycles, and the key ports answer
within 1 to 16 cycles without gaps. The key read beats of key set 4 are
counted by address, limb by limb and on each key port separately. The test
aborts once output 2 has its first write beat and one key port has delivered
all 288 beats of one key b limb of key set 4, and reads the port counts again
at the abort's write response. It fails unless output 1 is then complete,
output 2 partly written, output 3 without a beat and a limb of key set 4 whole
on one key port. The job must end ABORTED with ROTS_DONE = 2 and outputs 0 and
1 exact. The key ports are checked in the cycle in which the aborted job's own
record is seen, whether it comes before or after the record of the KS job on
queue 1, and no key read may then be outstanding. Every ciphertext write beat
of the test must land in a rotation output, in the limbs that the KS job
writes or in the status ring, and the input and c0 must be unchanged. The KS
job has l = 3 with rescale, so it writes six limbs of its eight-limb
destination buffer, and a write into the other two fails the test. The largest
KS job and the N = 2^13 job then run as in the other abort tests, and queue 0
goes on with an R = 2 job of the same shape, which must be exact and read c0
once. With the memory timing reversed in a copy of the test (WREADY in every
cycle, 300 cycles of key latency and gaps in 30 % of the key cycles), the
abort came after output 2 was written whole, with key set 4 not yet requested,
and the test failed on that check. With one stray write beat into the last
limb of the KS job's destination buffer, injected by a temporary change of the
ciphertext memory model (``TOP_SEED`` = 1, the test alone), the test failed on
the count of write beats outside the destinations and the status ring, and on
nothing else.

``make test-top-resident`` passed on commit ce62ce4 with ``TOP_SEED`` = 1, 2
and 3, each in a run of its own, all seven tests bit-exact in 898,883,
899,205 and 898,204 cycles. The runs took 347, 280 and 304 s of wall time on
two cores of the shared machine. Every job that the plan made resident read
c0 at most once, and on each seed 15 jobs wrote two or more outputs after a
single read of c0. On every seed the abort in ``top_rot_abort_ahead`` came at
output 2's first write beat with key set 3 requested and key set 4 not, so
the key traffic ran one pass ahead there.

In ``top_rot_abort_two_ahead`` the abort was accepted 149,657, 150,310 and
149,475 cycles after the doorbell. Output 2 then had 2,509, 2,494 and 2,429
of its 13,248 beats, and 516, 499 and 502 beats of key set 4 had arrived over
both key ports, with limb 0 of digit 0 whole on key port 0. The first burst
of key set 4 was requested 9,294, 9,228 and 9,142 cycles after output 2's
first write beat. Each job ended ABORTED with ROTS_DONE = 2 about 3,000
cycles after the abort, its record after that of the KS job, with 1,152
beats of key set 4 delivered, no key read outstanding, output 2 partly
written (2,880 beats) and outputs 3 to 7 untouched. The KS job wrote 1,728
beats, which are its six limbs.

.. list-table::
   :header-rows: 1

   * - test
     - cycles, ``TOP_SEED`` 1, 2 and 3
     - jobs that read c0 once over two or more outputs, on each seed
   * - ``top_rot_key_error``
     - 84,386, 84,437, 84,373
     - 3 of 3 (both key error jobs with ROTS_DONE = 4, and the next job)
   * - ``top_rot_abort``
     - 141,641, 141,801, 141,156
     - 1 (the aborted job, ROTS_DONE = 2)
   * - ``top_rot_mixed``
     - 100,353, 100,357, 100,033
     - 4 of the 5 rotation jobs (the fifth has R = 1 and keeps no c0)
   * - ``top_rot_errors``
     - 49,379, 49,051, 49,148
     - 1 (the next job). The input and c0 read errors end with
       ROTS_DONE = 0 and the write error with ROTS_DONE = 1, which cannot
       show residency.
   * - ``top_rot_key_error_ahead``
     - 93,026, 92,732, 92,940
     - 3 of 3
   * - ``top_rot_abort_ahead``
     - 141,663, 141,720, 141,868
     - 1 (the aborted job, ROTS_DONE = 2)
   * - ``top_rot_abort_two_ahead``
     - 288,435, 289,107, 288,686
     - 2 (the aborted job, ROTS_DONE = 2, and the R = 2 job on queue 0)

In the three abort tests the largest KS job was placed 105 to 323 cycles
after its doorbell and aborted with status ABORTED, and the N = 2^13 job
after it ended with OK and exact outputs.

Port and register probes
------------------------

``make test-top-probe`` runs the tests below on the 4 MiB builds of the
quick suite (``PROBE_BUILDS``, by default every build in ``BUILDS``). Each
test takes its expected values from the Interface chapter or from the model,
and the scoreboard checks every record and every output of a job that ends
with OK, as in the other top-level tests. The memory models keep their random
latency and backpressure unless a test fixes the latency to time an event.

.. list-table::
   :header-rows: 1

   * - test
     - rules (Interface chapter, section)
   * - ``top_probe_csr_map``
     - Register map and Control port: the response and data of every
       address from 0x000 to 0xFFC, every reset value, no write to an
       unmapped address or a read-only register that changes any register,
       reserved bits, the size limits, size writes with bits 31:5 set and
       with bits 4:0 outside 1 to 16 (0x25 reads back 5, 0x20 and 0x31 change
       nothing), descriptors and records over a four-entry queue and a
       two-entry status ring sized that way, misaligned and partial-strobe writes
       in the order of the response table, a partial-strobe RUN, accesses
       with address and data up to 40 cycles apart and responses held back,
       and IDLE against CYCLE on an idle block
   * - ``top_probe_reset``
     - Clock and reset: a reset with two jobs, a load and a pending
       interrupt in flight and with a write and a read response held on the
       control port, every register after it, a write and a read in the first
       cycle after reset, writes cut by reset at swept points of their
       address and data phases, no AXI traffic until the block is programmed,
       then an exact run
   * - ``top_probe_queue_ctrl``
     - Queue control: every command from every state, writes with several
       bits, DRAIN with S_SIZE or Q_SIZE zero, PAUSE with a job in flight and
       a fenced one waiting, RUN, DRAIN and PAUSE during an abort with a
       doorbell that must wait for RUN, DRAIN cancelled by RUN or PAUSE, and
       no STOPPED cause from PAUSE, also when it ends a drain whose target
       Q_CONS has reached while the last record is still to come
   * - ``top_probe_fetch_abort``
     - Queue control: an abort that overtakes a failing descriptor fetch,
       then DESC_ERROR, FETCH_ERROR and the pause after a fetch error, DRAIN
       fetching the same index again, and six DESC_ERROR records of
       descriptors with IRQ set, each right after a record that sets RECORD,
       which must leave exactly STOPPED and ERROR in IRQ_STATUS and have every
       field as the Job status section gives it
   * - ``top_probe_status_ring``
     - Status ring and Interrupt: a full ring, S_CONS ahead of S_PROD and
       far behind it, the 2^31 boundary, PHASE over five passes of a
       two-entry ring, both rings at 2^16 entries, each cause against its
       enable, and W1C
   * - ``top_probe_launch_order``
     - Queues and Ordering and hazards: no fetch from a paused queue, fetches
       in index order with one descriptor ahead of launch, Q_CONS at a fence,
       a load launched only after its queue's job and the next job only
       after the load's record, and round-robin launch over two queues
   * - ``top_probe_reserved_fields``
     - Job descriptor and Memory layout: every reserved descriptor bit set,
       the ignored fields of a load and of a KS job, and address bits below
       4 KiB
   * - ``top_probe_image_rules``
     - Parameter image and Image checks: unused prime beats, table entries
       and reserved bits filled, several legality faults at once, a CRC
       mismatch over a legality fault, a read error over a CRC mismatch, and
       the bursts of one image read
   * - ``top_probe_axi_channels``
     - AXI masters, Memory layout and Status ring: R taken while AW and W
       are held for 20,000 cycles, B taken while R is held, BREADY high
       outside reset (DMA chapter, Ordering), key port bursts only inside the
       key b-halves and none for limbs above the job's level, and a record
       written only after the write responses of its job
   * - ``top_probe_ring_wrap``
     - Queues and Parameter slots: LOADING during a load, references of two
       jobs on the active image, descriptor indices over a two-entry ring,
       both rings moved while every queue is paused, and an entry overwritten
       once Q_CONS has passed it
   * - ``top_probe_abort_held``
     - Ordering and hazards and Queue control: FENCE that does not wait for
       another queue, ABORT of a paused queue with a job in flight, and an
       abort after a job's write-back while a full ring holds its record,
       which keeps status OK
   * - ``top_probe_fetch_abort_sweep``
     - Queue control: an abort swept over 21 points around the arrival of a
       failing descriptor fetch. A DESC_ERROR record must come with
       FETCH_ERROR, and the index must run once after RUN.
   * - ``top_probe_reset_sweep``
     - Clock and reset: a reset during a load, at the first key beat, the
       first and last output beat of a job and its record, each followed by
       every register at its reset value, no AXI traffic, and an exact run
   * - ``top_probe_bready``
     - AXI masters and Clock and reset: BREADY in every cycle of a test with
       two loads, three jobs under long B gaps and two resets, one in a
       write-back. It must be high outside reset and low in reset. RREADY of
       each port must be high from reset until the port's first read beat,
       because the line buffer is empty then.
   * - ``top_probe_w1c_same_cycle``
     - Interrupt: each of the four causes raised against a W1C write of its
       bit, the write swept so that the clear reaches ``irq`` from three
       cycles before the set to three after, once with the bit clear and once
       with it set before the event. Every sweep must hit the same cycle.
   * - ``top_probe_axil_prot``
     - Control port and Register map: random nonzero ``awprot`` and
       ``arprot`` on every access, with the response and data of every
       address, read-write fields written beside reads, size writes,
       misaligned, partial-strobe and read-only writes, a load, an exact job
       and each cause against its enable and W1C

Every probe passed on commit 26003e2 on the KS and the KSR build with
``TOP_SEED`` 1, in 509,678 simulated cycles on each. No test took over
93,000 cycles. With the 40-cycle memory latency of the W1C probe, both
builds raise each cause 93 or 94 cycles after the descriptor fetch request
(RING_FULL after 46) and clear it 2 cycles after the push of the W1C write.
In each sweep the clear met the set in its own cycle once with the bit clear
before and once with it set. RING_FULL was set again after every later clear
while its record waited. No probe has found a fault in the design. The earlier runs failed only on faults of the tests themselves and of
the harness, which polled a moved status ring with the old ring's size. One
run took about 20 minutes on the loaded shared machine, so the target is not
part of ``make test``.

The first probes were written while the Interface chapter left five points
open. The chapter now states each of them, and the probes check them as
follows:

- A size write ignores bits 31:5, and bits 4:0 outside 1 to 16 change
  nothing. ``top_probe_csr_map`` reads back every such write to Q_SIZE and
  S_SIZE and runs records over rings sized that way.
- PAUSE never sets the STOPPED cause. ``top_probe_queue_ctrl`` checks it from
  PAUSED, from RUNNING and from DRAINING, the last once with descriptors left
  below the drain target and once with Q_CONS at the target and the last
  record still to come.
- A DESC_ERROR record never sets RECORD. ``top_probe_fetch_abort`` checks it
  in six rounds. The error beats carry random data with the IRQ flag and one
  bit each of OPCODE, SLOT and HOST_TAG forced to one, so a design that took
  the cause or one of those fields from them fails every round.
- A job is in flight for the PARAM_LOAD rule until its record is ready (its
  END). ``top_probe_launch_order`` checks the image read against END.
- BREADY is high outside reset. ``top_probe_bready`` checks it in every cycle
  of its run and ``top_probe_axi_channels`` in every cycle of its traffic.
  The other probes do not sample it. The cycle in which ``rst_n`` first reads high
  counts as reset, because the block samples ``rst_n`` only at the edge that
  ends it.
- RREADY is low only while the port's read line buffer is full. The buffer
  cannot be seen at the ports, so this rule is probed only in part.
  ``top_probe_bready`` checks that RREADY is high from reset until the port's
  first read beat. ``top_probe_axi_channels`` fails when an offered R beat
  waits 1,000 cycles while AW and W are held, which is a bound that the
  chapter does not give.

A cause that is set in the same cycle as a W1C write of it stays set.
Neither cycle can be seen at the ports, so ``top_probe_w1c_same_cycle``
times both at ``irq``, which follows IRQ_STATUS with the same delay for
either edge. With fixed memory latency and every READY high, it first
measures the delay from the descriptor fetch request to the rise of ``irq``
and from the push of a W1C write to its fall, and then places each write
from these two delays. When ``irq`` rises in another cycle than predicted,
the measured cycle is used. RING_FULL is set in every cycle in which its
record waits on the full ring, so the probe expects a clear that lands after
the set to leave that bit set.

``awprot`` and ``arprot`` are ignored. The harness drives them as zero in
every other test, and ``top_probe_axil_prot`` drives a random value from 1
to 7 on each access and checks that all seven values went out on both
channels.

Gate-level tests
----------------

The release check of the synthesized netlist runs on the control units,
because the netlist of the whole top level is too large to simulate. You run
it with ``make gate-top-synth`` and then ``make gate-top``. The KSR top level
of ``test-top-ksr`` is built with the netlists of ``gb_cmd``, ``gb_seq``
and ``gb_param`` in place of their RTL. ``top_ks``, ``top_rot``, ``top_mem_error`` and
``top_abort`` then run on it in Verilator against the C++ model, and the same
design is started from unknown state in Icarus and must leave reset with
every control output known. ``make gate-UNIT`` runs a unit's own testbench
on its netlist in the same way, for ``gb_modmul`` and ``gb_cmd``.

The bound checkers of a unit that runs as a netlist cannot bind to it and are
left out, apart from the AXI4-Lite checker on the ports of ``gb_cmd``. In
Verilator the netlist's flip-flops come from a model in ``dv/gate`` that
updates with a nonblocking assignment, because Verilator runs the library's
flip-flop primitive with blocking updates and lets one flop see another's
new value on the same edge.
Verilator simulates two states, so only the Icarus run can show an unknown
value, and it covers only reset and the first register reads after it. How
the netlists are prepared and what was run is given in the Implementation
chapter (Gate-level simulation).

Proofs
------

``make formal`` runs every SymbiYosys proof one after the other: the
gb_param_ctrl proof, the gb_cmd proof and the five gb_spad tasks. CI runs it
beside lint and elaboration. Each proof is registered in ``FORMAL_PROOFS``
with its wall-clock limit, 10 minutes for most, 15 for gb_cmd and 20 for the
gb_spad arbiter at 13 requesters. For every proof the run prints its engine
and how far the result reaches, unbounded or bounded at a stated depth, and
it ends with the count of passed and failed proofs. A proof that fails, that
is undecided (sby reports UNKNOWN) or that reaches its limit fails the run.
``make formal-param``, ``make formal-cmd`` and ``make formal-spad`` run the
proofs of one unit.

.. list-table::
   :header-rows: 1

   * - proof
     - engine
     - result
     - wall time
   * - ``param``
     - abc pdr
     - unbounded, PDR converged by frame 10
     - 2 s
   * - ``cmd``
     - smtbmc boolector
     - unbounded, k-induction at depth 4
     - 13 s
   * - ``spad-decode``
     - smtbmc yices
     - bounded at depth 1, which is complete for the combinational decoders
     - 4 s
   * - ``spad-prove-5``, ``spad-prove-7``, ``spad-prove-13``
     - smtbmc yices
     - unbounded, k-induction at depth 1
     - 0, 1 and 18 s
   * - ``spad-reach-13``
     - smtbmc yices
     - cover, bounded at depth 32, the 27-cycle wait reached by step 28
     - 3 s

These results are from ``make formal`` on commit 0c5bce4, whose RTL is that
of 18df15c, which passed all seven proofs in 43 s on two cores.

Coverage
--------

CI measures coverage on every run. It runs ``make test COVERAGE=1``, which
builds every test of ``make test`` with Verilator's line and user coverage,
runs it and keeps its data, and then ``make coverage COV_REUSE=1``, which
only merges that data and checks it. The report gives line and branch
coverage per unit against 90 %, and the hits of every cover point of the test
plan below. A checker's own lines do not count towards its unit. Lines can be
excluded in ``dv/coverage/exclusions.tsv``, each with a reason. Only lines
that no legal input reaches are excluded: constant functions that run at
elaboration only, and the default arms of state registers that hold only
their named states. For a unit below 90 % the run lists its uncovered lines
and branches by file.

Each row of ``dv/coverage/exclusions.tsv`` excludes one block of lines and
holds, separated by tabs, the source file, the reason and the text of each
line of the block in order, without its leading and trailing white space.
The run finds the block by that text, so the exclusion follows its lines
when code above them moves, and every line and branch point on the block is
dropped. The block must stand in its file exactly once: when a line of it
changes, or the same lines occur twice, ``make coverage`` names the row and
stops before it reads any data. To check the table alone and see the lines
each row excludes, run
``python3 dv/scripts/coverage.py --check-exclusions``.

The coverage step fails CI in any of these cases:

* a unit is below 90 % of its lines or of its branches,
* a row of ``dv/coverage/exclusions.tsv`` has no reason, or its lines do not
  occur exactly once in its file,
* a test plan cover point is not hit by ``make test``,
* a test fails on its coverage build, or a test wrote no data.

A point that no short test can reach may be listed in
``dv/coverage/long_points.tsv``, with the long target that hits it and the
reason. Such a point is printed with its target and reason when ``make test``
misses it, and does not fail the run. The list is empty. With
``COV_POINTS=report`` no point fails the run for lack of hits.

Every top-level build configuration of ``make test`` is built once, with or
without coverage, and one model runs every test of its build by plusarg. A
build whose tests would take too long in one process runs as several entries
of ``make test``, each a process of its own with its own tests and its own
data file. The first entry to start builds the model while holding a lock on
its folder, and the others wait for it and reuse it. The data files are named
after the process and kept in a folder per entry (``build/coverage/data``),
so no two processes write the same file.

.. list-table::
   :header-rows: 1

   * - entry
     - model
     - tests
   * - ``test-top-ks``
     - KS, 4 MiB
     - the quick suite
   * - ``test-top-ksr``
     - KSR, 4 MiB
     - the quick suite
   * - ``test-top-ksr-plan``
     - KSR, 4 MiB
     - the directed tests of ``test-top-cov-long`` and ``test-top-long-rules``
   * - ``test-top-ks-plan``
     - KS, 4 MiB
     - ``top_corner_commit_race`` of ``test-top-commit-race``
   * - ``test-top-rand``
     - the soak's KS and KSR models
     - two seeds of the random soak on each

Built without coverage and run with ``make test UNIT_TESTS="top-ks top-ksr
top-ksr-plan top-ks-plan" TEST_WORKERS=2`` on commit 9cf6b24, on two cores
beside other work, the four entries passed. ``test-top-ks`` took 142 s,
``test-top-ksr`` 336 s, ``test-top-ksr-plan`` 377 s (13 tests) and
``test-top-ks-plan`` 89 s. The two models were only linked again in that
run, because their objects were in the compiler cache, and each was linked
once. A build from scratch took 134 s (KS) and 158 s (KSR).

``make coverage`` without ``COV_REUSE=1`` builds and runs the tests itself.
Four tests run at once (``COV_WORKERS``), two of them top-level
(``COV_TOP_WORKERS``). A top-level build takes a lock, so only one compiles at
a time while earlier tests simulate, and it starts only when 6 GB of memory
are available (``COV_TOP_MIN_GB``). A build that waits longer than 60 minutes
(``COV_MEMORY_WAIT``) fails its test. Tests that build into one folder, such
as ``test-top-ksr`` and ``test-top-long-rules``, run one after the other.

The test plan's cover points are ``cover property`` statements in the
checkers ``rtl/sva/gb_cov_*.sv``, which are listed in ``rtl/gb_sva.f`` and
bound into every top-level build. Two scratchpad points are also counted
in the scratchpad testbench, because the top-level traffic never keeps a
request waiting long enough. The 27-cycle grant wait, which that testbench
forces in a directed case, is the ``grant_at_bound`` point of gb_spad's own
checker. The coverage build of the scratchpad testbench also binds
``gb_cov_spad``, so ``c_grant_aged`` counts there as well as at the top
level. To add the long targets' runs, name them in ``COV_LONG``:

.. code-block:: sh

   make coverage COV_LONG="top-cov-long top-cov-rings top-long-rules top-commit-race top-corners"

``test-top-cov-rings`` runs ``top_ring_15`` and ``top_ring_16`` of
``test-top-rings`` on the full scratchpad build, without the largest KS job,
for ``c_ring_15`` and ``c_ring_16``.

``test-top-cov-long`` holds the directed tests of the points that the quick
suites do not reach, and ``make test`` runs them in ``test-top-ksr-plan``.
Each test checks every record against the model, and every output of a job
that ends with OK bit for bit. They run on the 4 MiB KSR build of the quick
suite, which also runs KS jobs.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
     - points it aims at
   * - ``top_cov_errors_modup``
     - SLVERR and DECERR on the first and second key b limb of a job at
       N = 2^12, l+1 = 24, K = 8, dnum = 3, then an exact job
     - ``c_rderr_key*_*_modup``
   * - ``top_cov_errors_kmac``
     - SLVERR and DECERR on the first two own key b limbs of digit 1, and on
       every c0 limb, on the same image
     - ``c_rderr_*_kmac``
   * - ``top_cov_errors_moddown``
     - SLVERR and DECERR on the last two key b limbs of the last digit, and on
       c1 limbs 20 to 22, on the same image
     - every ``c_rderr_*_moddown``
   * - ``top_cov_special_counts``
     - one KS job on each of four slots with K = 6, 7, 8 and 11, side by side
       on four queues
     - ``c_k_6``, ``c_k_7``, ``c_k_8``, ``c_k_11``
   * - ``top_cov_param_read``
     - DECERR on the trailer of an image for a loaded slot, SLVERR on a prime
       beat for an empty slot while a job writes back, then a job on each slot
     - ``c_status_param_read``
   * - ``top_cov_abort_launch``
     - 32 aborts written 0 to 93 cycles after a descriptor beat, each job
       ABORTED, or dropped and run again after RUN
     - ``c_abort_launch``
   * - ``top_cov_abort_kmac``
     - two jobs on the image of the read-error tests, each aborted at the
       first beat of an own key b limb of digit 1 or 2, then an exact job
     - ``c_abort_kmac``
   * - ``top_cov_rot_six_seven``
     - ROT jobs with R = 6 (fused) and R = 7 (plain) at N = 2^12
     - ``c_rot_r6``, ``c_rot_r7``
   * - ``top_cov_spad_contention``
     - four KS jobs on four queues with a two-cycle memory and no
       backpressure, so that both contexts press on the scratchpad
     - ``c_grant_aged``
   * - ``top_cov_bank_release``
     - 15 pairs of KS jobs at N = 2^12, l+1 = 8, K = 2, dnum = 4 with a
       24-cycle memory and no backpressure. Queue 0's job is aborted in its
       first ModUp digit, and queue 1's job starts 1,110 to 1,250 cycles
       later in steps of 10, so that context 0 frees its constant bank around
       the SETUP of the other job's second digit. Queue 1's job is aborted
       once the first record is written, and an exact job runs on each queue
       after the sweep.
     - ``c_bconv_bank_freed``

The read-error tests place each error where the command order of the
Sequencer guide puts the failing read in the wanted phase. The port of a key
b limb is the design's choice, so each key error is placed on both key
ports and two neighbouring limbs in key order are used to reach both.
``top_cov_abort_launch`` fails unless at least one job is ABORTED before it
requests any read.
The delays of ``top_cov_bank_release`` fit the present timing of the
ModUp pipeline with that memory. A change that moves the SETUP's wait out of
the sweep leaves ``c_bconv_bank_freed`` unhit, and ``make coverage`` then
reports it as missed.

Each target named in ``COV_LONG`` is built with coverage and run, and its
data is merged for the cover points only, so that the line and branch figures
stay those of ``make test``. With ``COV_REUSE=1`` a test or target whose data
files are already in ``build/coverage/data`` is not run again. You can
override ``UNIT_TESTS`` to collect the cover points of the top-level tests
alone. The report prints the hits of each point for ``make test`` and for
each long target, then the points that were not hit. A long target that
fails on its coverage build, or wrote no data, fails the run.

Job phases
~~~~~~~~~~

Several points classify an event by the phase of the job it belongs to. The
phase is followed per job context from the unit command ports of gb_seq. It
starts at launch and only moves forward.

.. list-table::
   :header-rows: 1

   * - phase
     - entered when the job's context issues
   * - launch
     - nothing yet (header and key directory reads, checks, region wait)
   * - ModUp
     - its first command to gb_ntt, gb_bconv or gb_dma
   * - key inner product
     - its first gb_kmac command
   * - ModDown
     - its first gb_mdown command
   * - write-back
     - its first gb_dma write

A read error is classified by the phase in which gb_dma reports the failed
limb. A rotation job that reaches write-back stays in that phase for its
later rotations.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each
row is a one-line fault with its file, line, old and new text, and the check
that must catch it. ``make mutants`` runs every row of the table. It applies
each fault to a copy of the tree in ``build/mutants``, builds the copy, and
runs the row's unit test until its first failing check. A failed check or the
testbench's cycle watchdog kills the mutant. A build error, a crash or a
time-out does not. The run ends by printing how many rows were killed, proved
equivalent, waived, listed as known survivors, left surviving and not run.

A fault that leaves a combinational loop stops Verilator before any check
runs, so its row names ``elab`` in place of a test. Its module is then
elaborated with the script of ``make elab``, at the module's default
parameters, first unmutated and then mutated. The unmutated module must pass,
and the mutant is killed when the mutated one fails ``check -assert`` or the
latch check. This is cheaper than ``make elab`` on both builds, which needs
more memory than the shared machine had free for a copy.

A surviving mutant fails the run unless it is proved, waived or listed in
``dv/known_failures.txt``. A survivor named in ``PROVED`` of ``mutants.py``
counts as equivalent only when its proof in ``dv/mutants/eqy`` passes again
in the same run, and an undecided or failed proof fails the run. A proof that
takes more than a few minutes runs in ``make mutants-eqy`` instead, and its
row is waived in CI. At most two survivors are waived, each with its reason
in ``dv/mutants/waivers.tsv``.

.. list-table::
   :header-rows: 1

   * - mutant
     - module
     - outcome
   * - M07
     - gb_cmd_stat
     - survives ``test-cmd``, proved equivalent by eqy (k-induction) in every
       ``make mutants`` run
   * - M16
     - gb_kmac
     - survives ``test-kmac``, proved equivalent by its sby miter
       (k-induction at depth 2, about 40 s) in every ``make mutants`` run
   * - M18
     - gb_fifo
     - killed by ``test-mdown`` (``a_inputs_reduced`` of a gb_mdown lane
       multiplier)
   * - M27
     - gb_spad
     - survives ``test-spad``, proved equivalent by its sby miter
       (k-induction at depth 3, about 25 s) in every ``make mutants`` run
   * - M28
     - gb_spad_arb
     - killed by ``test-spad`` (``waiting_behind_aged`` of gb_spad_chk)
   * - M30
     - gb_keccak_round
     - killed by the elaboration check: 64 logic loops through the iota
       ``$xor`` on ``state_out[63:0]``
   * - M31
     - gb_seq_overlap
     - killed by ``test-seq``, and outside CI by ``top_long_rot_ranges`` of
       ``test-top-long-rules`` after 142,070 cycles (commit e2e805c)
   * - M32
     - gb_seq_overlap
     - killed by ``test-seq``, and outside CI by ``top_long_rot_ranges``
       after 106,755 cycles (93,945 cycles unmutated, pass, commit 03f83ac)

Every other row is killed by its unit test. In the CI runs of commits
b532a89 and 181615e, ``make mutants`` passed all 40 rows: 37 killed, M07
proved equivalent, and M16 and M27 waived, with none known, surviving or not
run. On commit 705c10c, ``mutants.py run kmac`` printed 2 mutants: M15
killed and M16 proved equivalent. On commit 9ea4349, ``mutants.py run spad``
printed 4 mutants: M26, M28 and M33 killed and M27 proved equivalent, with
no row waived. In the CI run of commit 04f0158, ``make mutants`` passed all
40 rows: 37 killed and M07, M16 and M27 proved equivalent, with none
waived, known, surviving or not run.

The miter of M16 compares the outputs of gb_kmac and its mutant with the lane
groups and RAMs as free stubs. While it compared the outputs alone, abc pdr
was undecided after 25 minutes, because the proof needs an invariant that
counts the last lines in flight against the completion queue. The miter now
asserts that count beside the outputs, together with the spacing of key-a
reads, the queue pointers and the agreement of the two copies' registers, so
k-induction closes at depth 2. Its only assumptions are reset in the first
cycle and the scratchpad's fixed read latency, which the miter models by
returning each granted read four cycles later. The header of
``dv/mutants/eqy/M16.sby`` lists the invariants.

The miter of M27 is built the way eqy builds one merged partition, because
eqy does not finish partitioning gb_spad. The scratchpad has two rows and one
coefficient per bank. The write-data register of the line slice and the
access valid and write registers stay in both copies, and every other
flip-flop is cut, compared and shared. Two further cuts keep the model small.
Each bank RAM is a stub that registers its port as a RAM uses it (the enable,
the write flag and address while enabled, and the write data while writing),
and the miter compares that register, so the read data can be free and the
same in both copies. The outputs of the slice's requester selects depend on
shared values only and are cut as well. With the bank words and the
3,744-bit selects in the model, bitwuzla took 5 to 17 minutes. The three
uncut registers are loaded from the grant of the cycle before, so
k-induction closes at depth 2, and the depth is 3 so that the base case
reaches a RAM write. The fault ``grant_valid & ~grant_write`` on the same
line fails the base case in step 2 on the write data of a bank RAM.

Some rows no longer sit on the line they were drawn on. M14 followed its
line into gb_bconv_reduce_group when the lane groups of gb_bconv became
modules of their own. M27 was drawn on ``if (grant_valid[g] &&
grant_write[g]) begin`` and moved, with the same and-to-or fault, to
``assign write_en = grant_valid & grant_write;`` when gb_spad's write
steering moved into its line slices. M36 followed the renaming of
gb_seq_pass's ``abort`` input to ``job_abort``. M30 first ran against
``test-kexp`` and now names the elaboration check.

M18 and M28 were dropped when their lines left the design and have come back
on the lines that now do their jobs. M18 was ``if (out_line_in) begin`` in
gb_mdown, the write enable of the hand-written output queue's storage. That
queue is now a gb_fifo instance, so M18 inverts the storage write enable of
gb_fifo (``if (push_fire) begin``). Because gb_fifo is shared, the fault also
reaches gb_mdown's other two queues. M28 was the lowest-set-bit pick of the
per-group arbiter (``pick = candidate & (~candidate + 1'b1);``, plus-to-minus).
The pairwise arbiter gives the same lowest-number rule with ``q < r`` in its
``beats`` term. That line has no addition, so M28 applies lt-to-ge to the
comparison instead.

You can run one mutant against another target outside CI, for example M31
against one test of ``test-top-long-rules``:

.. code-block:: sh

   python3 dv/scripts/mutants.py run-one M31 --test top-long-rules \
       --make-arg LONG_RULE_TESTS=top_long_rot_ranges

``python3 dv/scripts/mutants.py prove M16`` runs the sby miter of M16 on its
own.

Test plan
---------

Each row is one cover point. Points whose name ends in a number or a code
are one of a family (``c_status_ok`` to ``c_status_overlap``, one per status
code). The requirement column names the requirement in its own wording where
it has one. The last column names the make targets whose runs hit the point
in the run recorded under Results, or for a point that run did not reach,
in the earlier run. ``test`` stands for ``make test``. The points that only
the long targets ``test-top-cov-long``, ``test-top-long-rules`` and
``test-top-commit-race`` used to reach are now also hit by ``make test``,
which runs the same tests in ``test-top-ksr-plan`` and ``test-top-ks-plan``,
and ``c_ring_15`` and ``c_ring_16`` are hit by ``top_ring_quick_15`` and
``top_ring_quick_16`` of the KS quick suite.

.. csv-table::
   :header: point, hit when, requirement, checker (unit), hit by
   :widths: 22, 38, 22, 14, 14

   "``c_status_ok``", "a record with status OK is written", "use case 1, output is bit-exact to the C++ model", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-commit-race``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_status_aborted``", "a record with status ABORTED is written", "use case 4, the aborted job reports ABORTED", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_status_mem_error``", "a record with status MEM_ERROR is written", "use case 5, the job fails with status", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_write_error``", "a record with status WRITE_ERROR is written", "use case 5, the job fails with status", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_bad_opcode``", "a record with status BAD_OPCODE is written", "gb_cmd, job descriptors and status ring", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_bad_slot``", "a record with status BAD_SLOT is written", "gb_cmd, job descriptors and status ring", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_status_bad_keyset``", "a record with status BAD_KEYSET is written", "gb_cmd, job descriptors and status ring", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_bad_level``", "a record with status BAD_LEVEL is written", "gb_cmd, job descriptors and status ring", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_status_bad_rots``", "a record with status BAD_ROTS is written", "KSR, hoisted rotations", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_status_unsupported``", "a record with status UNSUPPORTED is written", "Builds, KS and KSR", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_too_large``", "a record with status TOO_LARGE is written", "gb_cmd, job descriptors and status ring", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_status_desc_error``", "a record with status DESC_ERROR is written", "a harness that drives AXI memory models with errors", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_param_crc``", "a record with status PARAM_CRC is written", "use case 3, illegal sets are rejected with status (CRC mismatch)", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_param_illegal``", "a record with status PARAM_ILLEGAL is written", "use case 3, illegal sets are rejected with status", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_status_param_read``", "a record with status PARAM_READ is written", "a harness that drives AXI memory models with errors", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-cov-long``"
   "``c_status_bad_partition``", "a record with status BAD_PARTITION is written", "use case 1, dnum chosen per job", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_status_overlap``", "a record with status OVERLAP is written", "KSR, hoisted rotations", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_opcode_ks``", "a record of a KS job is written", "Builds, KS", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-commit-race``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_opcode_rot``", "a record of a ROT job is written", "Builds, KSR", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_opcode_param_load``", "a record of a PARAM_LOAD is written", "use case 3, parameter replacement", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-commit-race``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_opcode_other``", "a record of an undefined opcode is written", "gb_cmd, job descriptors", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_desc_slverr``", "a descriptor fetch returns SLVERR", "a harness that drives AXI memory models with errors", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_desc_decerr``", "a descriptor fetch returns DECERR", "a harness that drives AXI memory models with errors", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_record_write_error``", "a status record write returns an error", "a harness that drives AXI memory models with errors", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_ring_full``", "a record waits because the status ring is full", "gb_cmd, status ring", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_ring_full_abort``", "a record waits on a full ring while a queue aborts", "use case 4 and gb_cmd, status ring", "gb_cov_cmd (gb_cmd)", "``test``, ``test-top-long-rules``"
   "``c_pause_busy``", "a running queue with a job in flight is paused", "gb_cmd, per-tenant pause", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_drain_stop``", "a draining queue stops with no job in flight", "gb_cmd, per-tenant drain", "gb_cov_cmd (gb_cmd)", "``test``"
   "``c_ring_12``", "a KS or ROT job at N = 2^12 ends with OK", "ring degree 2^12 to 2^16", "gb_cov_seq (gb_seq)", "``test``, ``test-top-commit-race``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_ring_13``", "a KS or ROT job at N = 2^13 ends with OK", "ring degree 2^12 to 2^16", "gb_cov_seq (gb_seq)", "``test``"
   "``c_ring_14``", "a KS or ROT job at N = 2^14 ends with OK", "ring degree 2^12 to 2^16", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_ring_15``", "a KS or ROT job at N = 2^15 ends with OK", "ring degree 2^12 to 2^16", "gb_cov_seq (gb_seq)", "``test``"
   "``c_ring_16``", "a KS or ROT job at N = 2^16 ends with OK", "ring degree 2^12 to 2^16", "gb_cov_seq (gb_seq)", "``test``"
   "``c_bconv_13_sources``", "a fused ModDown conversion of K = 12 special limbs and q_l is set up", "ModDown, INTT of the special limbs plus q_l when fused", "gb_cov_seq (gb_seq)", "``test``, ``test-top-corners``"
   "``c_rot_r1``", "a ROT job with R = 1 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_rot_r2``", "a ROT job with R = 2 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_rot_r3``", "a ROT job with R = 3 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``"
   "``c_rot_r4``", "a ROT job with R = 4 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_rot_r5``", "a ROT job with R = 5 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``"
   "``c_rot_r6``", "a ROT job with R = 6 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rot_r7``", "a ROT job with R = 7 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rot_r8``", "a ROT job with R = 8 ends with OK and every output written", "use case 6 and gb_auto, up to eight rotations", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_rot_one_pair``", "a ROT job with R > 1 ends with OK on one accumulator pair", "gb_kmac, two accumulator streams", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_rot_two_pairs``", "a ROT job with R > 1 ends with OK on two accumulator pairs", "use case 6, eight rotations share one ModUp", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_rot_hoisted``", "a ROT job with R > 1 ends with OK after one shared ModUp", "use case 6, eight rotations share one ModUp", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_rot_recompute``", "a ROT job with R > 1 ends with OK after repeating its ModUp", "gb_auto, ModUp hoisted across rotations", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_abort_launch``", "an abort hits a job in its launch phase, outside a region wait", "use case 4, aborted mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_abort_region_wait``", "an abort hits a job that has waited over a cycle for its region", "use case 4, scratchpad regions are freed", "gb_cov_seq (gb_seq)", "``test``"
   "``c_abort_modup``", "an abort hits a job in its ModUp phase", "use case 4, aborted mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-long-rules``"
   "``c_abort_kmac``", "an abort hits a job in its key inner product phase", "use case 4, aborted mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_abort_moddown``", "an abort hits a job in its ModDown phase", "use case 4, aborted mid-job", "gb_cov_seq (gb_seq)", "``test``"
   "``c_abort_write``", "an abort hits a job in its write-back phase", "use case 4, aborted mid-job", "gb_cov_seq (gb_seq)", "``test``"
   "``c_rderr_ct_slverr_modup``", "a ciphertext port read returns SLVERR in the ModUp phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``"
   "``c_rderr_ct_slverr_kmac``", "a ciphertext port read returns SLVERR in the key inner product phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_ct_slverr_moddown``", "a ciphertext port read returns SLVERR in the ModDown phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_ct_decerr_modup``", "a ciphertext port read returns DECERR in the ModUp phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``"
   "``c_rderr_ct_decerr_kmac``", "a ciphertext port read returns DECERR in the key inner product phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_ct_decerr_moddown``", "a ciphertext port read returns DECERR in the ModDown phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key0_slverr_modup``", "a key 0 port read returns SLVERR in the ModUp phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key0_slverr_kmac``", "a key 0 port read returns SLVERR in the key inner product phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key0_slverr_moddown``", "a key 0 port read returns SLVERR in the ModDown phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key0_decerr_modup``", "a key 0 port read returns DECERR in the ModUp phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key0_decerr_kmac``", "a key 0 port read returns DECERR in the key inner product phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key0_decerr_moddown``", "a key 0 port read returns DECERR in the ModDown phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key1_slverr_modup``", "a key 1 port read returns SLVERR in the ModUp phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key1_slverr_kmac``", "a key 1 port read returns SLVERR in the key inner product phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key1_slverr_moddown``", "a key 1 port read returns SLVERR in the ModDown phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key1_decerr_modup``", "a key 1 port read returns DECERR in the ModUp phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key1_decerr_kmac``", "a key 1 port read returns DECERR in the key inner product phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_rderr_key1_decerr_moddown``", "a key 1 port read returns DECERR in the ModDown phase", "use case 5, SLVERR or DECERR on a key or ciphertext fetch mid-job", "gb_cov_seq (gb_seq)", "``test``, ``test-top-cov-long``"
   "``c_wrerr_slverr``", "a write-back returns SLVERR", "use case 5, the job fails with status", "gb_cov_seq (gb_seq)", "``test``"
   "``c_wrerr_decerr``", "a write-back returns DECERR", "use case 5, the job fails with status", "gb_cov_seq (gb_seq)", "``test``"
   "``c_slot_change``", "a job launches beside a running job of another slot", "use case 3, a slot change between back-to-back jobs", "gb_cov_seq (gb_seq)", "``test``"
   "``c_bconv_bank_freed``", "a gb_bconv SETUP offer waits while the other context's job ends and frees its constant bank, and a fresh bank choice would differ from the offered one", "handshakes carry concurrent assertions (an offered command holds until taken)", "gb_cov_seq (gb_seq)", "``test``"
   "``c_c0_resident_write``", "a rotation job that holds all of c0 in its region issues a write-back", "use case 6, c0 read once per job when it is kept resident (Sequencer, Buffer plan)", "gb_cov_seq (gb_seq)", "``test``, ``test-top-resident``"
   "``top_rot_plan_resident``", "rotation jobs at N = 2^12 whose region with c0 resident is 109 limbs of the 114 in half of the 4 MiB scratchpad (c0 resident) or 115 and 118 limbs ((8, 32) rings), and R = 1 jobs with (8, 32, 32) rings at exactly 114 limbs and (8, 32) rings at 117. Each job runs alone, and its plan is checked by the key b limbs fetched while its input is held back (D_b), NTT_BUSY (kept digits), whether rotation 1's key b is read before output 0 is written (two pairs) and the c0 read beats (resident c0)", "Sequencer, Buffer plan and Rotation jobs", "top-level harness", "``test``"
   "``top_rot_plan_edges``", "rotation jobs at N = 2^12, K = 6 and R = 2 that take the second pair at 114 limbs and not at 115, and that keep their digits at 114 limbs and not at 115, then KS jobs with (8, 32) rings at F = 62 (114 limbs) and (4, 16) rings at F = 63, each checked as in ``top_rot_plan_resident``", "Sequencer, Buffer plan", "top-level harness", "``test``"
   "``top_rot_plan_rings``", "rotation jobs at N = 2^13 with (1, 16) rings at exactly half of the scratchpad (57 limbs) and (2, 8) rings where (1, 16) would take 58, and at N = 2^14 a footprint of 29 limbs, more than half, with (2, 16) rings at R = 1 and kept digits in all 57 limbs at R = 2, each checked as in ``top_rot_plan_resident``", "Sequencer, Buffer plan", "top-level harness", "``test-top-rot-long``"
   "``top_rot_plan_beside``", "an R = 8 rotation job at l+1 = 1 and K = 1 and the K = 6 job that keeps its digits at 114 limbs, each placed after a KS job at slot 0 whose region ends at 1,792 lines (1,856 left: c0 resident in 1,744 lines, digits kept in 1,824) and in the eighth grain (1,600 left: (8, 32) rings in 1,376 lines, the ModUp repeated with (4, 16) rings in 1,408), checked as in ``top_rot_plan_resident`` with NTT_BUSY counted over both jobs", "Sequencer, Buffer plan (free space)", "top-level harness", "``test-top-rot-long``"
   "``top_rot_plan_wait``", "rotation jobs launched beside a KS job at N = 2^13 whose region of 111 limbs (3,552 lines) leaves too little space for them, which must wait and then take the plan of the empty scratchpad (c0 resident at l+1 = 1 and K = 1, kept digits at l+1 = 9 and K = 6), checked as in ``top_rot_plan_resident`` with NTT_BUSY counted over both jobs and the rotation job's first key b read after the KS job's last write.", "Sequencer, Job flow and Buffer plan", "top-level harness", "``test``"
   "``top_rot_plan_too_large``", "the smallest rotation job at N = 2^16 (F = 15, 3,840 of 3,648 lines) and a rotation job with F = 29 at N = 2^15 (3,712 lines) end TOO_LARGE with START equal to END, DETAIL zero and no input or key read", "Interface, Launch checks (check 9)", "top-level harness", "``test``"
   "``c_dnum_1``", "a job with a key set of dnum = 1 passes the launch checks", "use case 1, dnum in {1,2,3,4,6} and corner case dnum=1", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_dnum_2``", "a job with a key set of dnum = 2 passes the launch checks", "use case 1, dnum in {1,2,3,4,6}", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-commit-race``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_dnum_3``", "a job with a key set of dnum = 3 passes the launch checks", "use case 1, dnum in {1,2,3,4,6}", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-corners``"
   "``c_dnum_4``", "a job with a key set of dnum = 4 passes the launch checks", "use case 1, dnum in {1,2,3,4,6}", "gb_cov_launch (gb_seq_launch)", "``test``"
   "``c_dnum_6``", "a job with a key set of dnum = 6 passes the launch checks", "use case 1, dnum in {1,2,3,4,6}", "gb_cov_launch (gb_seq_launch)", "``test``"
   "``c_short_digit``", "a job whose last digit is shorter than alpha passes the launch checks", "corner case, a short last digit", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-corners``"
   "``c_k_1``", "a job with K = 1 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-commit-race``"
   "``c_k_2``", "a job with K = 2 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_k_3``", "a job with K = 3 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``"
   "``c_k_4``", "a job with K = 4 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-corners``"
   "``c_k_5``", "a job with K = 5 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``"
   "``c_k_6``", "a job with K = 6 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-cov-long``"
   "``c_k_7``", "a job with K = 7 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-cov-long``"
   "``c_k_8``", "a job with K = 8 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-cov-long``"
   "``c_k_9``", "a job with K = 9 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-long-rules``"
   "``c_k_10``", "a job with K = 10 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-long-rules``"
   "``c_k_11``", "a job with K = 11 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-cov-long``"
   "``c_k_12``", "a job with K = 12 passes the launch checks", "up to 12 special primes", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-corners``"
   "``c_rescale_on``", "a job with RESCALE passes the launch checks", "output optionally rescaled by q_l", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_rescale_off``", "a job without RESCALE passes the launch checks", "output optionally rescaled by q_l", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-commit-race``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_rescale_level_1``", "a job at l = 1 with RESCALE passes the launch checks", "corner case, rescale at level 1", "gb_cov_launch (gb_seq_launch)", "``test``, ``test-top-corners``"
   "``c_abort_parked_load``", "an abort hits its queue's parked parameter load", "use case 4 and gb_param, double-buffered slots", "gb_cov_param (gb_param)", "``test``"
   "``c_abort_loading_load``", "an abort hits its queue's parameter load while the image is read", "use case 4 and gb_param, double-buffered slots", "gb_cov_param (gb_param)", "``test``"
   "``top_abort_load_read``", "a load into slot 3 aborted after 1, 8, 24, 32 and all 33 of its image bursts, with 200 cycles of read latency and ARREADY in a quarter of the cycles on the ciphertext port. No image burst may rise later than four cycles after BVALID of the ABORT write, the ABORTED record's AW must follow the RLAST of every image burst issued, and no image burst or beat may follow the record. The record keeps the generation, the queue ends PAUSED with STOPPED, the slot is neither LOADING nor PARKED, and the same image then loads and serves a KS job exact under the next generation", "Interface, Queue control (a cancelled load stops its image read) and Ordering and hazards", "top-level harness", "``test``"
   "``c_load_parked``", "a parameter load is parked behind references", "use case 3, replaced while other tenants' jobs run", "gb_cov_param (gb_param)", "``test``, ``test-top-commit-race``, ``test-top-long-rules``, ``test-top-corners``"
   "``c_commit_race``", "a launch takes a reference in the cycle its slot commits", "corner case, a commit racing a launch on the same slot", "gb_cov_param (gb_param)", "``test``, ``test-top-commit-race``"
   "``c_grant_aged``", "a scratchpad request is granted after the age limit of 16 cycles", "gb_spad, priority with aging", "gb_cov_spad (gb_spad)", "``test-spad``"
   "``grant_at_bound``", "a scratchpad request is granted after waiting exactly the 27-cycle bound", "gb_spad, every grant within a bound", "gb_spad_chk (gb_spad)", "``test``"

Results
-------

The design RTL of this revision is that of commit de1c067 with the changes
that the README lists under Release status: three in the region plan of
gb_seq_ctx and the stop of a cancelled load's image read. Each row names the
revision it ran on. Commit 093d7b3 differs from de1c067 only by the
``BEAT_W`` parameter of gb_dma_wr and the ``COEF_W`` parameter of
gb_auto_lanes, whose defaults keep each block as it was. The unit figures that every run
of ``make test`` prints are given in the chapter of each unit.

The top-level entries of ``make test`` were run on coverage builds on commit
bbf5fa6, whose RTL is that of 18df15c, with

.. code-block:: sh

   make test COVERAGE=1 UNIT_TESTS="top-ks top-ks-plan" TEST_WORKERS=2
   make test COVERAGE=1 UNIT_TESTS="top-ksr top-ksr-plan" TEST_WORKERS=2
   make test COVERAGE=1 UNIT_TESTS="top-rand spad" TEST_WORKERS=2
   make test COVERAGE=1 UNIT_TESTS=modmul
   make coverage COV_REUSE=1 UNIT_TESTS="top-ks top-ks-plan top-ksr top-ksr-plan top-rand spad modmul"

on two cores of the shared machine. Every entry passed. ``test-top-ksr-plan``
was run again alone after ``top_cov_abort_kmac`` was added, and its data
replaced that of the first run. The other ten unit tests and the model were
not run with coverage on this commit. Over these entries every unit meets
90 % of lines and of branches, and 98 of the 100 test plan points are hit.
Every point that was reached only by ``test-top-cov-long``,
``test-top-long-rules`` and ``test-top-commit-race`` is hit by ``make test``
(``c_commit_race`` once, ``c_ring_14`` twice), and ``c_abort_kmac``, which
no test of ``make test`` reached, is hit twice by ``top_cov_abort_kmac``.
``c_ring_15`` and ``c_ring_16`` are not hit, because this run was made before
``top_ring_quick_15`` and ``top_ring_quick_16`` joined ``make test``.

.. list-table::
   :header-rows: 1

   * - entry
     - time with coverage
     - simulation alone
   * - ``test-top-ks``, ``test-top-ks-plan``
     - 306 and 240 s, side by side
     - the KS model built once in 133 s, then 173 and 107 s
   * - ``test-top-ksr``, ``test-top-ksr-plan``
     - 600 and 646 s, side by side
     - the KSR model built once in 151 s, then 449 and 495 s
   * - ``test-top-rand``
     - 634 s
     - two models in 194 and 165 s, then 275 s for four seeds
   * - ``test-spad``, ``test-modmul``
     - 154 and 14 s
     -

The line and branch figures of this run, over the top-level entries and the
two unit tests only:

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - gb_auto
     - 65 of 66, 98.5 %
     - 64 of 64, 100 %
   * - gb_bconv
     - 168 of 168, 100 %
     - 142 of 142, 100 %
   * - gb_cmd
     - 114 of 117, 97.4 %
     - 133 of 138, 96.4 %
   * - common blocks
     - 6 of 6, 100 %
     - 22 of 22, 100 %
   * - gb_dma
     - 154 of 161, 95.7 %
     - 183 of 184, 99.5 %
   * - gb_kexp
     - 167 of 167, 100 %
     - 70 of 70, 100 %
   * - gb_kmac
     - 80 of 80, 100 %
     - 70 of 70, 100 %
   * - gb_mdown
     - 108 of 108, 100 %
     - 97 of 98, 99.0 %
   * - gb_modmul
     - 4 of 4, 100 %
     - 8 of 8, 100 %
   * - gb_ntt
     - 282 of 282, 100 %
     - 283 of 284, 99.6 %
   * - gb_param
     - 293 of 294, 99.7 %
     - 177 of 188, 94.1 %
   * - gb_seq
     - 639 of 649, 98.5 %
     - 564 of 574, 98.3 %
   * - gb_spad
     - 66 of 66, 100 %
     - 22 of 22, 100 %

Without coverage the same entries took 142, 89, 336 and 377 s (see
Coverage), so the coverage builds simulated about 30 % slower, and their
models took as long to build. The second run of ``test-top-ksr-plan``, with
its 14 tests, took 831 s at a load of 8 to 9 on eight cores.

Runs
~~~~

The table gives the last run of each target outside CI. The long runs were
made on commit e032b15, each on a core of its own unless stated. The later
commits add ``top_cov_abort_kmac``, ``top_rot_abort_two_ahead`` and
``top_cov_bank_release``, add the cover point ``c_bconv_bank_freed`` to the
coverage checker of gb_seq, move two helpers of the top-level tests (the
read-write field table of the probes and ``wait_key_beats``) without
changing what a test does, and change scripts, proof configurations, layout
settings and documents. The design RTL has not changed since de1c067 except
in the region plan of gb_seq_ctx (51e905b, c422b7f, 729949f). The rows that
name fb7e329 or c422b7f were run on a core of their own beside layout runs,
and no long run has been made on 729949f or later.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - target
     - commit
     - result
   * - ``make test-top-uc1-13 UC_SHARDS=2``, ``UC_SHARD`` 0 and 1
     - e032b15
     - pass: 108 and 104 legal jobs bit-exact and 12 and 16 rejected
       (6,161,200 and 6,216,902 cycles), 212 legal jobs and 28 rejections in
       all
   * - ``make test-top-long``
     - e032b15
     - pass: the use-case-1 sweep at N = 2^12 with 106 legal pairs bit-exact
       and 14 rejected (6,137,349 cycles) and the rest of the long suite (36
       passed, 9 KSR tests skipped on the KS build), the quick suite at 500
       cycles of latency (22 passed), the one-limb-ring tests (3) and the KSR
       tests (3)
   * - ``make test-top-rings``
     - e032b15
     - 4 of 4 pass, ``top_ring_16_max`` in 2,270,657 cycles
   * - ``make test-top-corners``
     - e032b15
     - 4 of 4 pass
   * - ``make test-top-perf``, ``TOP_SEED`` 1, 2 and 3
     - e032b15
     - 71,072 / 71,183 / 71,146 cycles per job, 93.88 / 93.75 / 93.69 % by
       NTT_BUSY (93.65 / 93.51 / 93.55 % by 66,560 busy cycles per job), 24 of
       24 bit-exact on each
   * - ``make test-top-uc3``
     - e032b15
     - 2 of 2 pass: 200 jobs bit-exact, and a slot change adds 8 and 6 idle
       datapath cycles (limit 1,500)
   * - ``make test-top-uc45``
     - e032b15
     - 9 of 9 pass
   * - ``make test-top-uc3``
     - e243af0
     - 2 of 2 pass: 200 jobs bit-exact, and a slot change adds 8 and 6 idle
       datapath cycles (limit 1,500)
   * - ``make test-top-uc45``
     - e243af0
     - 9 of 9 pass
   * - ``make test-top-uc6``, ``TOP_SEED`` 1 and 2
     - fb7e329
     - 54.5 % and 54.5 % (316,673 against 581,580 cycles, and 316,972 against
       581,655), bit-exact, the same counts as on e032b15
   * - ``make test-top-rot-long`` without ``top_rot_n16_r8``
     - e032b15
     - ``top_review_kept_offsets`` (427,301 cycles), ``top_rot_n16_r1``
       (2,903,999), ``top_rot_recompute`` (987,864) and the four tests of the
       one-limb-ring build pass
   * - ``top_review_kept_offsets`` and ``top_rot_n16_r1`` of
       ``test-top-rot-long``, on its full-scratchpad build
     - fb7e329
     - both pass, in 427,301 and 2,903,999 cycles
   * - ``top_rot_recompute`` of ``test-top-rot-long``, and the region-plan
       tests, on the 4 MiB KSR build
     - c422b7f
     - ``top_rot_recompute`` passes in 987,864 cycles, and the six
       ``top_rot_plan_*`` tests with ``top_rot``, ``top_rot_mixed`` and
       ``top_rot_resident`` pass
   * - ``make test-top-rot-n16-r8 ROT_THREADS=3``
     - e032b15
     - pass: status OK, ROTS_DONE 8, every output bit-exact, 23,073,744 cycles
       from launch to record, the same count as on de1c067. It ran at 4,000 to
       6,900 cycles per second on three cores of its own, and was stopped for
       30 minutes while CI was timed
   * - ``make test-top-resident``, ``TOP_SEED`` 1, 2 and 3
     - fb7e329
     - 7 of 7 pass bit-exactly on each seed
   * - ``make test-top-review``, ``TOP_SEED`` 1
     - fb7e329
     - 5 of 5 pass: ``top_review_abort_pair_sweep`` (361,862 cycles),
       ``top_review_launch_ahead`` (74,862), ``top_review_reset_ahead``
       (69,264), ``top_review_wide_recompute`` (388,757) and
       ``top_review_wide_dnum6`` (657,116), on two cores shared with other
       work
   * - ``make test-top-cov-long``, ``test-top-long-rules``
     - e032b15
     - 8 of 8 and 5 of 5 pass (also in ``make test`` since)
   * - ``make test-top-probe``, ``TOP_SEED`` 1
     - e032b15
     - 16 of 16 pass on the KS and on the KSR build
   * - ``make test-top-rand-long``
     - e032b15
     - 48 of 48 seeds pass, KS and KSR seeds 101 to 124, 4,992 descriptors,
       every record and output as the model gives (also on 18df15c)
   * - ``make test-model-long``, ``test-ntt-long``, ``test-auto-long``,
       ``test-bconv-long``
     - e032b15
     - 246, 317, 25,549 and 83 checks pass, none fail. The CRT error is 82 to
       208 against the bound of 845, and NTT utilization 100.0 % at N = 2^12
       and 96.3 % at 2^13.
   * - ``make test-seq-perf``, ``test-dma-seeds``
     - e032b15
     - 5 of 5 cases pass: use case 2 with unit models at 68,024 cycles per job,
       use case 6 in 267,550 cycles (49.2 %), and 12 of 12 DMA seeds pass
   * - ``make synth``
     - de1c067
     - pass: the 24 unit and block models and ``gb_top`` meet 2,778 ps,
       ``gb_top`` +209.5 ps with 29,526,778 cells (Implementation chapter,
       Results)
   * - ``make gate-top-synth``, ``gate-top-reset``, ``gate-top-sim``
     - de1c067
     - netlists of ``gb_cmd`` (28,606 cells, +380.4 ps), ``gb_seq`` (75,933
       cells, 16 RAM macros, +431.1 ps) and ``gb_param`` (126,102 cells, 492
       RAM macros, +517.1 ps). The reset check passes, and ``top_ks``
       (20,094 cycles), ``top_mem_error`` (14,042), ``top_abort`` (22,010)
       and ``top_rot`` (154,487) pass bit-exactly
   * - ``make gate-modmul``, ``gate-cmd``
     - 80fde5a (the RTL of b75be71)
     - 24 of 24 cases and 10,682 of 10,682 checks pass on the netlists, and the
       Icarus reset checks pass (Implementation chapter, Gate-level simulation)
   * - ``make pnr-param_load``
     - 18df15c
     - signed off (Implementation chapter, Layout)
   * - ``mutants.py run-one`` M31 and M32 against ``top_long_rot_ranges``
     - de1c067
     - both killed, at 142,070 and 107,104 cycles. The unmutated test passes
       in 93,476 cycles
   * - ``mutants.py prove M27``
     - 9ea4349
     - pass, k-induction at depth 3 with bitwuzla in 24 to 27 s on two cores
       (three runs). The earlier miter (1171baf), with the bank words and the
       requester selects in the model, passed at depth 2 in 4.8 minutes
   * - ``mutants.py run spad``
     - 9ea4349
     - M26, M28 and M33 killed by ``test-spad``, M27 survives it and is proved
       equivalent in 18 s
   * - ``mutants.py prove M16``
     - 705c10c
     - pass, k-induction at depth 2 with yices in 39 to 44 s on two cores
       (the induction step 22 s). abc pdr on the earlier miter (e1b0218),
       which compared the outputs alone, was undecided after 25 minutes at
       frame 52
   * - ``mutants.py run kmac``
     - 705c10c
     - M15 killed by ``test-kmac``, M16 survives it and is proved equivalent
   * - ``bash .ci/run`` in a fresh clone with an empty HOME
     - b532a89
     - on two cores (``taskset -c 0,1``, one test worker) with long runs on
       the other six: 450 passed, 0 failed (lint 256, elab 2, formal 7, test
       19 entries, coverage 126, mutants 40) in 74 minutes
   * - ``bash .ci/run`` in a fresh clone with an empty HOME
     - 181615e
     - on eight cores with nothing else running: 450 passed, 0 failed in 23
       minutes, with the same coverage figures and 100 of 100 points
   * - ``bash .ci/run`` in a fresh clone with an empty HOME
     - 04f0158
     - on eight cores with nothing else running: 451 passed, 0 failed (lint
       256, elab 2, formal 7, test 19 entries, coverage 127, mutants 40) in
       21 minutes. The top-level entries took 536 s (``test-top-ks``), 790 s
       (``test-top-ksr``), 943 s (``test-top-ksr-plan``), 579 s
       (``test-top-rand``) and 158 s (``test-top-ks-plan``). Coverage as
       above, 101 of 101 points, ``c_bconv_bank_freed`` hit 10 times.
       Mutants: 37 killed, M07, M16 and M27 proved equivalent, none waived

Proofs
~~~~~~

``make formal`` runs in CI. In the two-core CI run of commit b532a89 the
seven tasks passed in 63 s.

.. list-table::
   :header-rows: 1

   * - proof
     - result on b532a89
     - make target
   * - gb_param_ctrl: no mixed generation, no reference-count underflow, no
       lost commit, a cancelled load never commits
     - unbounded pass, abc pdr, 2 queues and 2 slots
     - ``formal-param``
   * - gb_cmd: per-queue record order, nothing lost or duplicated, one
       DESC_ERROR record per fetch error, a waiting record source always
       served, an abort ends only after its load's record
     - unbounded pass, k-induction at depth 4 (smtbmc with boolector), four
       queues
     - ``formal-cmd``
   * - gb_spad: every grant within the bound, one grant per group
     - the decode check bounded at depth 1, unbounded pass (k-induction at
       depth 1, smtbmc with yices) at 5, 7 and the full 13 requesters with 12
       groups, and a cover of the 27-cycle wait at 13, reached by step 28
     - ``formal-spad``

Coverage
~~~~~~~~

The coverage step of the CI run of commit 8b7f217 on eight cores (``make
test COVERAGE=1``, then ``make coverage COV_REUSE=1``) passed. Every test of
``make test`` passed on its coverage build, every unit meets 90 % of its
lines and of its branches with the exclusions of
``dv/coverage/exclusions.tsv``, and ``make test`` hits all 102 points of the
test plan, so ``dv/coverage/long_points.tsv`` lists none.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - gb_auto
     - 66 of 66, 100 %
     - 64 of 64, 100 %
   * - gb_bconv
     - 176 of 176, 100 %
     - 142 of 142, 100 %
   * - gb_cmd
     - 117 of 117, 100 %
     - 136 of 138, 98.6 %
   * - common blocks
     - 6 of 6, 100 %
     - 22 of 22, 100 %
   * - gb_dma
     - 164 of 164, 100 %
     - 186 of 186, 100 %
   * - gb_kexp
     - 167 of 167, 100 %
     - 70 of 70, 100 %
   * - gb_kmac
     - 80 of 80, 100 %
     - 70 of 70, 100 %
   * - gb_mdown
     - 108 of 108, 100 %
     - 97 of 98, 99.0 %
   * - gb_modmul
     - 4 of 4, 100 %
     - 8 of 8, 100 %
   * - gb_ntt
     - 282 of 282, 100 %
     - 283 of 284, 99.6 %
   * - gb_param
     - 297 of 297, 100 %
     - 189 of 192, 98.4 %
   * - gb_seq
     - 645 of 649, 99.4 %
     - 570 of 574, 99.3 %
   * - gb_spad
     - 66 of 66, 100 %
     - 22 of 22, 100 %

Verilator counts a line where a procedural statement or a branch sits, so
continuous assignments and declarations are not counted. The lines that the
exclusions remove are the constant functions of gb_auto_lanes and gb_crc32
and ten default arms of state registers. What stays uncovered is reachable
and left in the figures, for example in gb_seq the deepest ring choice
(``fit_or``) and an earlier pass that fails after a later one
(``fail_pass``).
