DMA
===

gb_dma moves limbs between host memory and the scratchpad over three AXI4
masters with 512-bit data. The ciphertext port (``m_ct_*``) reads and writes.
The two key ports (``m_key0_*``, ``m_key1_*``) only read. The ciphertext port
also carries the descriptor fetches and status records of gb_cmd and the
parameter image reads of gb_param.

Organization
------------

A command from gb_seq passes through a one-entry input stage and goes to one
of four engines: a read engine for each port and a write engine on the
ciphertext port. A WRITE command always uses the ciphertext port, whatever
its PORT field holds. Each engine queues up to four commands, so you can keep
issuing while earlier limbs are still in flight. An engine holds at most eight
commands between acceptance and completion, which is the depth of its
completion queue.

A read engine splits its limb into 1 KiB bursts of 16 beats in address order
and issues them as fast as the port takes them, up to 32 bursts outstanding
per port and direction, across command boundaries. The engine does not keep
room for the data of every burst in flight. RREADY follows the space in its
line buffer, so the memory holds back what the buffer cannot take, and the
buffer only has to cover the wait for a scratchpad write grant.

Read data goes into two RAMs of 64 words of 512 bits, even beats in bank 0
and odd beats in bank 1, so a read of both banks at one address returns a
beat pair and a line of 18 beats is nine pairs. Because coefficients are
packed densely and little-endian, a line is simply its 18 beats
concatenated (bits ``512*b +: 512`` of the line are beat ``b``), so neither
side needs shifting. The engine reads the pairs of its oldest line into a
line register, one per cycle, as soon as each pair is complete, so the line
is ready one cycle after its last beat arrives. A round-robin select over the
three read engines, registered, presents one engine's line register to the
scratchpad write port. The engine holds the line until the write is granted
and reads the first pair of its next line in the same cycle. Reading a line
takes nine cycles and its beats take 18, so an engine keeps full rate as
long as its line is granted within about nine cycles on average.

The write engine keeps up to two line reads in flight on the scratchpad read
port. Each line owns one of two line registers from its request until it has
drained into the engine's pair of 64-word RAMs, one beat pair per cycle, and
lines drain in request order. A request goes out once a line of room is
reserved and fewer than two lines hold a register, where a line with at most
six pairs left to drain no longer counts, because the earliest response,
after a grant in the next cycle and ``GB_SPAD_RD_LAT`` cycles, then finds its
register empty. Draining a line takes ten cycles against the 18 cycles of its
beats on W, and the grant wait of one line overlaps the next, so the engine
keeps full rate while a read is granted within about 20 cycles on average.
With one line in flight the limit was about nine cycles, and the write-back
of a rotation job ran at about 0.68 beats per cycle at the top level
(``make test-top-uc6``). The RAMs are read one beat per cycle, alternating
banks, into a four-entry queue for the W channel.

.. list-table::
   :header-rows: 1

   * - quantity
     - value
   * - beats per line
     - 18
   * - beats per limb of ``N`` coefficients
     - ``9N/128`` (288 at ``N = 2^12``, 4,608 at ``N = 2^16``)
   * - bursts per limb
     - ``9N/2048``
   * - commands queued per engine
     - 4
   * - line buffer per engine
     - 64 beat pairs (seven lines) in two RAMs of 64 x 512 bits, and one
       line register per read engine and two for the write engine
   * - scratchpad line reads in flight, write engine
     - 2
   * - bursts outstanding per port and direction
     - 32, counted from the address issue to the last read beat or the write
       response
   * - commands open per engine, from acceptance to completion
     - 8

A limb address must be 1 KiB aligned, so every burst is a whole 16-beat INCR
burst that stays inside one 4 KiB page. ARSIZE and AWSIZE are 64 bytes, the
cache attribute is 0011 and the protection attribute is 000. Every write beat
has all strobes set.

Storage
-------

Each of the four engines keeps its line buffer in two 64 x 512-bit RAMs
behind ``gb_ram_1r1w``. The wrapper maps each RAM to eight register-file
macros of 64 words by 64 bits, so an engine has 16 macros and the unit 64. A
word holds one beat, so no write needs a mask.

The line registers stay flip-flops, one per engine (4 x 9,216 = 36,864).
The scratchpad port moves a whole line of 9,216 bits in one cycle, and a
read line has to be held at that width until its write is granted. Doing
that from RAM would take a macro array a line wide, 144 register-file macros
per engine instead of 16. The rest of the flip-flops are the beat registers
at the ports, the four-entry W queue, the command and burst queues and the
counters.

.. list-table::
   :header-rows: 1

   * - figure, ``make synth-dma``
     - value
   * - cells
     - 191,130
   * - area
     - 44,805 µm², 14,700 µm² of it in macros
   * - flip-flops
     - 45,829
   * - RAM macros
     - 64 ``fakeregfile_64x64``
   * - worst setup slack at the slow corner, 2,778 ps clock
     - +725.6 ps

ID use
------

Each stream of the block has its own ID, and all bursts of one stream use it.
AXI returns responses of one ID in order, so data comes back in address order
within each stream and no reorder buffer is needed. The slave may return
different IDs out of order and interleave their read bursts.

.. list-table::
   :header-rows: 1

   * - port
     - channel
     - ID
     - stream
   * - ciphertext
     - read
     - 0
     - limb reads
   * - ciphertext
     - read
     - 1
     - descriptor fetch
   * - ciphertext
     - read
     - 2
     - parameter image
   * - ciphertext
     - write
     - 0
     - limb writes
   * - ciphertext
     - write
     - 1
     - status records
   * - key 0, key 1
     - read
     - 0
     - limb reads

Ordering
--------

Commands on one port complete in the order gb_dma accepted them. On the
ciphertext port this order covers reads and writes together. Commands on
different ports complete in any order. ``done_valid`` carries at most one
completion per cycle, taken round robin over the three ports.

A READ completes after the scratchpad has granted the write of its last line,
so any read granted later sees the new data. A WRITE completes when the write
responses of all its bursts are back.

The write address of a burst is always accepted before its first data beat,
and W follows the order of AW. WLAST is set on beat 16 of a limb burst and on
the single beat of a status record.

Arbitration is round robin everywhere, so no client starves:

* ciphertext read address, per burst, over limb reads, descriptor fetch and
  image read. Once the outstanding count allows an issue, a waiting client
  gets one of the next three bursts.
* ciphertext write address, per burst, over limb writes and status records.
* scratchpad write port, per line, over the three read engines.
* completions, over the three ports.

Each client has at most one request in flight, and its ``*_req_ready`` is low
until that request has finished. A descriptor fetch is one beat and returns
on ``desc_rsp_*``. A status record is one beat with full strobes and returns
its write response on ``stat_done_*``. An image read is 33 bursts (32 of 16
beats and one of 8, because the image base is 4 KiB aligned and the image is
520 beats). Unless it is cancelled, it returns exactly ``GB_IMG_BEATS``
beats in address order, with ``img_beat_last`` on the last.

Responses have no ready. Each is driven from a register for one cycle, and
you must take it in that cycle. RREADY of each port follows the space in its
limb line buffer, which drains into the scratchpad, and BREADY is high
outside reset. Neither waits for another AXI channel or for the completion
order. A full line buffer delays client beats on the ciphertext port but
never drops them.

``img_busy`` is high from the cycle after an image request is taken until
the read ends. A whole read ends with its last beat, and ``img_busy`` is low
in the next cycle. A one-cycle pulse on ``img_cancel`` during a read stops
it. A burst chosen in the cycle of the pulse still goes out, so no new image
burst appears on AR later than the cycle after the pulse, and a burst
already on AR stays there until ARREADY. From the cycle after the pulse no
image beat reaches ``img_beat_valid``. The bursts already issued still
return all their beats under the AXI rules, and gb_dma discards them.
``img_busy`` then falls once no image burst is outstanding: no later than
three cycles after the last RLAST handshake of those bursts or two cycles
after the pulse, whichever is later, and never before that RLAST. A request
offered in the cycle of the pulse is not taken, even if ``img_req_ready`` is
high, and a pulse with no read in progress has no effect. The next read
starts at beat 0.

Error handling
--------------

``done_resp`` is the worst response of the limb, DECERR over SLVERR over
OKAY, taken over every read beat or every write response. EXOKAY counts as
OKAY. A failed burst does not stop anything. Every beat of it is taken, and
the read data is written to the scratchpad as it arrived, so a failed READ
writes all lines of its limb and then completes. Treat those lines as
garbage. A failed WRITE still sends all of its data and completes after its
last write response. The next command on the port is unaffected.

Client responses carry their own response codes: ``desc_rsp_resp`` for the
descriptor, ``img_beat_resp`` on every image beat and ``stat_done_resp`` for
the status record.

While ``rst_n`` is low every VALID and READY output of gb_dma is low. Reset
clears every queue, counter and buffer, so the slave behind each master must
be reset together with the block and must not answer bursts issued before
the reset. In the first cycle after reset gb_dma accepts a command and a
request from each client.

Measured rates
--------------

``make test-dma`` measures the rates below in its ``read_rate`` and
``write_rate`` cases. Each port streams four limbs of ``N = 2^16`` at a fixed
memory latency of 500 cycles. The memory model leaves a random 2 % of cycles
idle on R and W and 5 % on the address channels, and the scratchpad grants
60 % of requests. The rate is the number of beats divided by the cycles from
the first beat to the last. The model's idle cycles alone cap the rate at
0.98, against a target of 0.95. The table gives the run of commit 5036ac2.

.. list-table::
   :header-rows: 1

   * - path
     - beats per cycle
   * - ciphertext read
     - 0.980
   * - key 0 read
     - 0.981
   * - key 1 read
     - 0.980
   * - ciphertext write
     - 0.978

At the top level, ``make test-top-uc6`` charges every write slot that the
memory offers and gb_dma leaves unused to a cause (Sequencer chapter, Use
case 6 by cause). In use case 6 the write engine, the AW channel and the
command register together lose at most nine slots in a rotation of 26,496
beats, and the read engines never hold RREADY low on the key ports.

Verification
------------

The unit test (``make test-dma``) runs gb_dma against a C++ memory model on
all three masters with random latency up to 500 cycles, random backpressure
on every channel, out-of-order return across IDs with interleaved bursts, and
SLVERR or DECERR on chosen bursts. A behavioral scratchpad grants with random
delay and returns read data ``GB_SPAD_RD_LAT`` cycles after the grant. The
expected memory image and scratchpad lines come from a bit-by-bit packing
reference. The test also checks completion order per port, client data and
responses, and the reset behavior above. Four cases cancel image reads: in
the cycle of the request, at ten points of a read with slow and fast
ARREADY, beside limb traffic with the ciphertext line buffer full, and with
no read in progress. Each checks the cancel timing above cycle by cycle and
follows a cancelled read with a whole one, checked beat by beat. The bound checkers (``gb_dma_chk``
and ``gb_axi_chk`` on each master) check handshakes, burst rules, the
outstanding limit, per-ID response counts and the internal buffer limits,
including that no scratchpad line lands in the write engine before the
previous one has drained, during every case. ``gb_dma_chk`` also checks the
image cancel: no new image burst on AR from the second cycle after the
pulse until the next read is taken, no image beat from the cycle after it,
``img_busy`` falling only with no image burst outstanding and within the
bound above, and no read started by a request taken in the cycle of the
pulse. ``make test-dma-seeds`` repeats every case on eight more
seeds and is not part of CI.
