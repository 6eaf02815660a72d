Microarchitecture
=================

This guide describes how the units of Goby-FHE talk to each other. What is
seen at the block's ports is in the interface specification. Widths, field
positions, opcodes and status codes are defined once, in
``rtl/include/gb_defs.vh``, and every unit includes that file.

Clock and reset
---------------

Every unit runs on ``clk`` and takes the synchronous, active-low ``rst_n``.
Control state is reset. RAM contents are not, and no unit reads a RAM word
that it has not written since reset.

Unit commands
-------------

gb_seq is the only unit that decides what runs. It drives each datapath unit
through one command port and receives one completion per command.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``cmd_valid``
     - gb_seq to unit
     - a command is offered
   * - ``cmd_ready``
     - unit to gb_seq
     - the unit takes the command in this cycle
   * - ``cmd_data``
     - gb_seq to unit
     - the command, laid out as in the include file
   * - ``done_valid``
     - unit to gb_seq
     - one command has finished, a single-cycle pulse
   * - ``done_tag``
     - unit to gb_seq
     - the finished command's tag

The handshake is the usual valid and ready pair. ``cmd_data`` must be stable
while ``cmd_valid`` is asserted and ``cmd_ready`` is low. A unit executes its
own commands in order and reports them in order, except gb_kexp and gb_dma,
whose lanes and ports run several commands at once and may report them in any
order. ``done_valid`` has no ready
signal, so gb_seq must take one completion per unit in every cycle. A unit
reports completion only after its last scratchpad write of that command has
been granted, so that any read granted later returns the new data.

A command is issued only when its source lines are complete and its
destination is free, so a unit never waits for data once it has started.
Every command finishes in a bounded time. An abort therefore needs no cancel
signal: gb_seq stops issuing the job's commands and waits for those already
issued to complete.

The tag is ``GB_TAG_W`` bits wide and means nothing to the unit.

Footprint
---------

A job's minimum region, in limbs of ``N/256`` lines, is

``F = 3(l+1) + 2*alpha + 3K + 5`` for a key switch, and

``F = (l+1) + 2*alpha + 2*min(R, 2)*(l+1+K) + K + 7`` for a rotation job,

which counts the NTT-form input, the coefficient-form ping-pong buffer, one or
two accumulator pairs, the ModDown source buffer of ``K+1`` limbs and one limb
for each ring (targets, key b, key a and the c ring, plus two automorphism
rings for a rotation job). A job with ``F*N/256 > 12*SPAD_ROWS`` is rejected
at launch with TOO_LARGE. gb_seq may give a job more ring space than the
minimum when the scratchpad has room.

Scratchpad requesters
---------------------

Every requester has one line port on gb_spad, indexed by the ``GB_SREQ_*``
numbers. Port vectors are packed with requester ``r`` at
``[r*W +: W]``.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``req_valid``
     - 1
     - a line request is offered
   * - ``req_ready``
     - 1
     - the request is granted in this cycle
   * - ``req_write``
     - 1
     - write (1) or read (0)
   * - ``req_slot``
     - ``GB_SLOT_W``
     - absolute line slot
   * - ``req_wdata``
     - ``GB_LINE_W``
     - write data, coefficient ``c`` at ``[36*c +: 36]``
   * - ``rsp_valid``
     - 1
     - read data is valid
   * - ``rsp_data``
     - ``GB_LINE_W``
     - read data

A request must stay valid and unchanged until it is granted. The read data of
a request granted in cycle ``t`` is returned with ``rsp_valid`` in cycle
``t + GB_SPAD_RD_LAT``, in grant order, and cannot be stalled. Slot ``s``
lies in group ``s mod 12`` at row ``s div 12``. A write granted before a read
of the same slot is seen by that read.

The arbiter grants each group to at most one requester per cycle. Fixed
priority follows the requester number, lowest first, and a request that has
waited ``GB_SPAD_AGE_LIMIT`` cycles is raised above every request that has
not. The grant bound is stated in the scratchpad section of this guide.

Limb buffers
------------

A limb of ring degree ``N`` occupies ``N/256`` consecutive line slots, and
line ``k`` of the limb lies at its base slot plus ``k``. gb_seq allocates job
regions in grains of ``GB_REGION_GRAIN`` lines and never places a limb across
the end of the scratchpad, so a unit adds the line index to the base slot
without wrapping.

Constants
---------

A command carries the modulus ``q``, its Barrett constant
``mu = floor(2^72 / q)`` and whatever scalar its unit needs. gb_seq reads
them from gb_param when it issues the command. gb_bconv builds its
conversion constants from the pairwise table through its own gb_param read
port. gb_param derives ``[P^-1] mod q_i`` and ``[P] mod q_i`` for every Q
prime of an image before it commits the image.

The constant read port is a valid and ready request of slot, image, kind
(``GB_PRD_*``) and two basis indices. The response follows in order, exactly
``GB_PRD_LAT`` cycles after the request is accepted, on ``GB_PRD_DATA_W``
bits, low bits first.

DMA side ports
--------------

gb_dma serves gb_seq's limb commands and three small clients on its
ciphertext port.

.. list-table::
   :header-rows: 1

   * - client
     - request
     - response
   * - gb_cmd descriptor fetch
     - ``desc_req_valid``, ``desc_req_ready``, ``desc_req_addr``
     - ``desc_rsp_valid``, ``desc_rsp_data`` (512 bits), ``desc_rsp_resp``
   * - gb_cmd status record
     - ``stat_req_valid``, ``stat_req_ready``, ``stat_req_addr``,
       ``stat_req_data``
     - ``stat_done_valid``, ``stat_done_resp``
   * - gb_param image
     - ``img_req_valid``, ``img_req_ready``, ``img_req_addr``
     - ``img_beat_valid``, ``img_beat_data``, ``img_beat_last``,
       ``img_beat_resp``

Each client has at most one request outstanding. Responses have no ready
signal. An image read returns exactly ``GB_IMG_BEATS`` beats in address
order. The limb command's completion carries ``done_resp``, the worst
response of the limb's bursts (DECERR over SLVERR over OKAY).

Control
-------

gb_cmd offers a job to gb_seq with ``job_valid``, ``job_ready``,
``job_desc``, ``job_queue`` and ``job_index`` (the descriptor's consumer
index). gb_seq reports ``ctx_free`` (a job context is free) and
``queue_busy`` (one bit per queue with a job not yet retired), so that
gb_cmd's round-robin never offers a job that gb_seq cannot take. A job
whose descriptor has FENCE set is offered only while its queue is not busy.
gb_seq retires jobs through ``cpl_valid``, ``cpl_ready`` and the fields of
the status record, in launch order within a queue. ``cpl_ready`` is low
while the status ring is full.

A PARAM_LOAD goes from gb_cmd to gb_param and never takes a job context.
gb_cmd offers it only when its queue is not busy and holds that queue's next
descriptor until gb_param reports the load done, so every queue retires in
descriptor order.

gb_seq takes a reference on a slot at launch with ``acq_valid`` and
``acq_slot``. One cycle later gb_param answers with ``acq_ok`` (the slot has
an active image), ``acq_image`` and ``acq_gen``. A launch in the same cycle
as a commit gets the old image. gb_seq gives the reference back with
``rel_valid``, ``rel_slot`` and ``rel_image``.
