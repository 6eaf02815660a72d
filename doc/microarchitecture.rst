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
own commands in order and reports them in order, except gb_kexp, whose lanes
run several commands at once and may report them in any order, and gb_dma,
which keeps order within each port but not across ports. A gb_dma read that
fails still writes every line of its limb with whatever data returned, so
gb_seq must treat those lines as garbage. ``done_valid`` has no ready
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

``F = (l+1) + 2*alpha + 2*(l+1+K) + K + 7`` for a rotation job,

which counts the NTT-form input, the coefficient-form ping-pong buffer, one
accumulator pair, the ModDown source buffer of ``K+1`` limbs and one limb
for each ring (targets, key b, key a and the c ring, plus two automorphism
rings for a rotation job). A job with ``F*N/256 > 12*SPAD_ROWS`` is rejected
at launch with TOO_LARGE. gb_seq may give a job more ring space than the
minimum when the scratchpad has room. A rotation job with ``R > 1``
additionally keeps its extended digits (``beta*(l+1+K) - (l+1)`` limbs) when
they fit, and a second accumulator pair (``2*(l+1+K)`` limbs) when it keeps
its digits and the pair fits too. The sequencer chapter gives the rule.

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
bits, low bits first. A HEADER read returns the low 64 bits of the image's
header beat with the fields at their image positions. Q, MU, PSI, PSI_INV and SEED reads take the basis index in ``index_a`` and
return the value in the low bits. A KEYDIR read returns
the 256-bit key directory entry ``index_a``. TABLE returns entry
(``index_a``, ``index_b``), and PINV and PMOD return the derived constants of
Q prime ``index_a``.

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
     - ``img_req_valid``, ``img_req_ready``, ``img_req_addr``,
       ``img_cancel``
     - ``img_beat_valid``, ``img_beat_data``, ``img_beat_last``,
       ``img_beat_resp``, ``img_busy``

Each client has at most one request outstanding. Responses have no ready
signal. An image read returns exactly ``GB_IMG_BEATS`` beats in address
order, unless ``img_cancel`` ends it. ``img_busy`` is high until every
burst of the read has returned. The limb command's completion carries ``done_resp``, the worst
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
descriptor order. gb_param also sees gb_cmd's ``abort_valid`` and
``abort_queue``. An abort cancels that queue's load if it is parked or has
not committed, and gb_param then reports it done with status ABORTED and the
slot's current generation. Every accepted load gets exactly one
``load_done_valid``, and gb_cmd's abort of the queue completes only after
it.

gb_seq takes a reference on a slot at launch with ``acq_valid`` and
``acq_slot``. One cycle later gb_param answers with ``acq_ok`` (the slot has
an active image), ``acq_image`` and ``acq_gen``. A launch in the same cycle
as a commit gets the old image. gb_seq gives the reference back with
``rel_valid``, ``rel_slot`` and ``rel_image``.

Unit ports
----------

Every unit has exactly the ports below, so that gb_top can be wired from this
list. Widths use the defines of the include file. ``clk`` and ``rst_n`` come
first in every unit.

A scratchpad read port named ``P`` has ``P_req_valid`` (out), ``P_req_ready``
(in), ``P_req_slot[GB_SLOT_W-1:0]`` (out), ``P_rsp_valid`` (in) and
``P_rsp_data[GB_LINE_W-1:0]`` (in). A scratchpad write port named ``P`` has
``P_req_valid`` (out), ``P_req_ready`` (in), ``P_req_slot`` (out) and
``P_req_wdata[GB_LINE_W-1:0]`` (out). A command port has ``cmd_valid`` (in),
``cmd_ready`` (out) and ``cmd_data`` (in) of the unit's ``GB_*_W`` width,
with ``done_valid`` and ``done_tag[GB_TAG_W-1:0]`` (out). A constant read
port named ``P`` has ``P_req_valid``, ``P_req_ready``, ``P_req_slot[2:0]``,
``P_req_image``, ``P_req_kind[GB_PRD_KIND_W-1:0]``,
``P_req_index_a[GB_BASIS_W-1:0]``, ``P_req_index_b[GB_BASIS_W-1:0]``,
``P_rsp_valid`` and ``P_rsp_data[GB_PRD_DATA_W-1:0]``, with gb_param as the
target.

.. list-table::
   :header-rows: 1

   * - unit
     - ports after ``clk`` and ``rst_n``
   * - gb_modmul
     - ``en``, ``in_valid``, ``in_a``, ``in_b``, ``in_q`` (36 bits each),
       ``in_mu`` (37 bits), ``out_valid``, ``out_r`` (36 bits). The result
       appears ``GB_MODMUL_LAT`` enabled cycles later. Inputs must be below
       ``q``.
   * - gb_ntt
     - command port, ``spad_rd``, ``spad_wr``, ``busy`` (out, butterflies did
       useful work this cycle)
   * - gb_bconv
     - command port, ``spad_rd``, ``spad_wr``, constant read port ``prd``
   * - gb_kmac
     - command port, ``spad_rd``, ``spad_wr``
   * - gb_mdown
     - command port, ``spad_rd``, ``spad_wr``
   * - gb_kexp
     - command port, ``spad_wr``
   * - gb_auto
     - command port, ``spad_rd``, ``spad_wr`` (KSR build only)
   * - gb_spad
     - parameter ``ROWS``; ``req_valid``, ``req_ready``, ``req_write``,
       ``rsp_valid`` (one bit per requester), ``req_slot``, ``req_wdata``,
       ``rsp_data`` (requester ``r`` at ``[r*W +: W]``)
   * - gb_dma
     - command port plus ``done_resp[1:0]``; ``spad_wr`` (memory to
       scratchpad), ``spad_rd`` (scratchpad to memory); the client ports
       ``desc_req_valid``, ``desc_req_ready``, ``desc_req_addr[63:0]``,
       ``desc_rsp_valid``, ``desc_rsp_data[511:0]``, ``desc_rsp_resp[1:0]``,
       ``stat_req_valid``, ``stat_req_ready``, ``stat_req_addr[63:0]``,
       ``stat_req_data[511:0]``, ``stat_done_valid``, ``stat_done_resp[1:0]``,
       ``img_req_valid``, ``img_req_ready``, ``img_req_addr[63:0]``,
       ``img_cancel``, ``img_busy``, ``img_beat_valid``,
       ``img_beat_data[511:0]``, ``img_beat_last``, ``img_beat_resp[1:0]``;
       the masters ``m_ct_*``, ``m_key0_*`` and
       ``m_key1_*`` as at gb_top
   * - gb_param
     - ``load_valid``, ``load_ready``, ``load_queue[1:0]``,
       ``load_slot[2:0]``, ``load_addr[63:0]``; ``load_done_valid``,
       ``load_done_queue[1:0]``, ``load_done_status[7:0]``,
       ``load_done_detail[31:0]``, ``load_done_slot[2:0]``,
       ``load_done_gen[31:0]``; the master side of the image client port,
       with ``img_cancel`` (out) and ``img_busy`` (in);
       ``acq_valid``, ``acq_slot[2:0]`` (in) and ``acq_ok``, ``acq_image``,
       ``acq_gen[31:0]`` (out, registered, valid in the next cycle);
       ``rel_valid``, ``rel_slot[2:0]``, ``rel_image``; ``abort_valid``,
       ``abort_queue[1:0]`` (in, from gb_cmd); constant read ports
       ``seq_prd`` and ``bconv_prd``; ``slot_state[8*64-1:0]``
   * - gb_cmd
     - parameters ``KSR`` and ``SPAD_ROWS``; the AXI4-Lite slave ``s_axil_*``
       and ``irq``; the master side of the descriptor and status client
       ports; ``job_valid``, ``job_ready``, ``job_desc[511:0]``,
       ``job_queue[1:0]``, ``job_index[31:0]``; ``ctx_free``,
       ``queue_busy[3:0]`` (in); ``cpl_valid``, ``cpl_ready``,
       ``cpl_queue[1:0]``, ``cpl_irq``, ``cpl_record[511:0]`` (every record
       field but PHASE); ``abort_valid``, ``abort_queue[1:0]``; the master
       side of gb_param's load port; ``slot_state`` (in); ``ntt_busy``,
       ``dp_idle`` (in); ``cycle[63:0]`` (out)
   * - gb_seq
     - parameters ``KSR``, ``SPAD_ROWS`` and ``ONE_LIMB_RINGS``; the other
       side of every gb_cmd job, completion and abort signal; ``cycle``
       (in); ``dp_idle`` (out); ``acq_*``, ``rel_*`` and the constant read
       port ``prd``; one command and done port per unit, prefixed
       ``ntt_``, ``bconv_``, ``kmac_``, ``mdown_``, ``kexp_``, ``dma_``
       (with ``dma_done_resp``) and ``auto_``, which stays idle in the KS
       build

gb_param's ``slot_state`` holds, for slot ``s`` at ``[64*s +: 64]``: bit 0
valid (the slot has an active image), bit 1 the active image, bit 2 a load
running, bit 3 a load parked, bits 11:8 and 15:12 the references on images 0
and 1, and bits 63:32 the generation.

Top-level ports
---------------

gb_top has the parameters ``KSR`` (0 or 1), ``SPAD_ROWS`` (4,864) and
``ONE_LIMB_RINGS`` (0), and the ports below.

.. list-table::
   :header-rows: 1

   * - group
     - signals
   * - clock, reset, interrupt
     - ``clk``, ``rst_n``, ``irq``
   * - AXI4-Lite slave
     - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr[11:0]``,
       ``s_axil_awprot[2:0]``, ``s_axil_wvalid``, ``s_axil_wready``,
       ``s_axil_wdata[31:0]``, ``s_axil_wstrb[3:0]``, ``s_axil_bvalid``,
       ``s_axil_bready``, ``s_axil_bresp[1:0]``, ``s_axil_arvalid``,
       ``s_axil_arready``, ``s_axil_araddr[11:0]``, ``s_axil_arprot[2:0]``,
       ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata[31:0]``,
       ``s_axil_rresp[1:0]``
   * - ciphertext master (AXI4)
     - ``m_ct_awvalid``, ``m_ct_awready``, ``m_ct_awid[4:0]``,
       ``m_ct_awaddr[63:0]``, ``m_ct_awlen[7:0]``, ``m_ct_awsize[2:0]``,
       ``m_ct_awburst[1:0]``, ``m_ct_awcache[3:0]``, ``m_ct_awprot[2:0]``,
       ``m_ct_wvalid``, ``m_ct_wready``, ``m_ct_wdata[511:0]``,
       ``m_ct_wstrb[63:0]``, ``m_ct_wlast``, ``m_ct_bvalid``,
       ``m_ct_bready``, ``m_ct_bid[4:0]``, ``m_ct_bresp[1:0]``,
       ``m_ct_arvalid``, ``m_ct_arready``, ``m_ct_arid[4:0]``,
       ``m_ct_araddr[63:0]``, ``m_ct_arlen[7:0]``, ``m_ct_arsize[2:0]``,
       ``m_ct_arburst[1:0]``, ``m_ct_arcache[3:0]``, ``m_ct_arprot[2:0]``,
       ``m_ct_rvalid``, ``m_ct_rready``, ``m_ct_rid[4:0]``,
       ``m_ct_rdata[511:0]``, ``m_ct_rresp[1:0]``, ``m_ct_rlast``
   * - key masters (AXI4, read only)
     - ``m_key0_*`` and ``m_key1_*``, each with the ``ar*`` and ``r*``
       signals of the ciphertext master
