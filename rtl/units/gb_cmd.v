// Command unit: registers, queues and status ring
`include "gb_defs.vh"

module gb_cmd #(
    parameter integer KSR = 0,
    parameter integer SPAD_ROWS = `GB_SPAD_ROWS_FULL
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // AXI4-Lite slave
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [ `GB_LITE_ADDR_W-1:0] s_axil_awaddr,
    // Protection bits are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    input  wire [ `GB_LITE_DATA_W-1:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    output wire [                 1:0] s_axil_bresp,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    input  wire [ `GB_LITE_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,
    output wire [ `GB_LITE_DATA_W-1:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        irq,
    // Descriptor client
    output wire                        desc_req_valid,
    input  wire                        desc_req_ready,
    output wire [                63:0] desc_req_addr,
    input  wire                        desc_rsp_valid,
    input  wire [      `GB_DESC_W-1:0] desc_rsp_data,
    input  wire [                 1:0] desc_rsp_resp,
    // Status client
    output wire                        stat_req_valid,
    input  wire                        stat_req_ready,
    output wire [                63:0] stat_req_addr,
    output wire [      `GB_DESC_W-1:0] stat_req_data,
    input  wire                        stat_done_valid,
    input  wire [                 1:0] stat_done_resp,
    // Jobs to the sequencer
    output wire                        job_valid,
    input  wire                        job_ready,
    output wire [      `GB_DESC_W-1:0] job_desc,
    output wire [                 1:0] job_queue,
    output wire [                31:0] job_index,
    input  wire                        ctx_free,
    input  wire [  `GB_NUM_QUEUES-1:0] queue_busy,
    input  wire                        cpl_valid,
    output wire                        cpl_ready,
    input  wire [                 1:0] cpl_queue,
    input  wire                        cpl_irq,
    // Record bits above DESC_INDEX are zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `GB_DESC_W-1:0] cpl_record,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        abort_valid,
    output wire [                 1:0] abort_queue,
    // Parameter loads
    output wire                        load_valid,
    input  wire                        load_ready,
    output wire [                 1:0] load_queue,
    output wire [                 2:0] load_slot,
    output wire [                63:0] load_addr,
    input  wire                        load_done_valid,
    input  wire [                 1:0] load_done_queue,
    input  wire [        `GB_ST_W-1:0] load_done_status,
    input  wire [                31:0] load_done_detail,
    // The load record takes its slot from the descriptor.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 2:0] load_done_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `GB_GEN_W-1:0] load_done_gen,
    input  wire [`GB_NUM_SLOTS*64-1:0] slot_state,
    // Counters
    input  wire                        ntt_busy,
    input  wire                        dp_idle,
    output wire [                63:0] cycle
);

  localparam integer Queues = `GB_NUM_QUEUES;
  localparam integer DescW = `GB_DESC_W;
  localparam integer RecW = 288;
  localparam [1:0] KindJob = 2'd0;
  localparam [1:0] KindLoad = 2'd1;
  localparam [15:0] SpadRows = SPAD_ROWS[15:0];
  localparam [31:0] ConfigValue = {SpadRows, 15'd0, KSR != 0};

  // ---------------------------------------------------------------------------
  // AXI4-Lite write and read channels

  reg                       aw_held_reg;
  reg [`GB_LITE_ADDR_W-1:0] aw_addr_reg;
  reg                       w_held_reg;
  reg [`GB_LITE_DATA_W-1:0] w_data_reg;
  reg [                3:0] w_strb_reg;
  reg                       bvalid_reg;
  reg [                1:0] bresp_reg;
  reg                       rvalid_reg;
  reg [`GB_LITE_DATA_W-1:0] rdata_reg;
  reg [                1:0] rresp_reg;

  assign s_axil_awready = rst_n && !aw_held_reg;
  assign s_axil_wready  = rst_n && !w_held_reg;
  assign s_axil_bvalid  = rst_n && bvalid_reg;
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = rst_n && !rvalid_reg;
  assign s_axil_rvalid  = rst_n && rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

  wire do_write = aw_held_reg && w_held_reg && !bvalid_reg;

  // Map an address
  function automatic is_mapped(input [`GB_LITE_ADDR_W-1:0] addr);
    begin
      case (addr[11:7])
        5'b00000:
        is_mapped = (addr[6:0] == 7'h00) || (addr[6:0] == 7'h04) || (addr[6:0] == 7'h10) ||
            (addr[6:0] == 7'h14) || ((addr[6:0] >= 7'h20) && (addr[6:0] <= 7'h38));
        5'b00010: is_mapped = (addr[4:0] <= 5'h18);
        5'b00100: is_mapped = (addr[6:0] <= 7'h10);
        5'b00110: is_mapped = (addr[3:0] <= 4'h4);
        default: is_mapped = 1'b0;
      endcase
    end
  endfunction

  function automatic [1:0] access_resp(input [`GB_LITE_ADDR_W-1:0] addr);
    begin
      if (addr[1:0] != 2'b00) access_resp = `GB_RESP_SLVERR;
      else if (!is_mapped(addr)) access_resp = `GB_RESP_DECERR;
      else access_resp = `GB_RESP_OKAY;
    end
  endfunction

  wire [1:0] write_resp = (access_resp(
      aw_addr_reg
  ) != `GB_RESP_OKAY) ? access_resp(
      aw_addr_reg
  ) : ((w_strb_reg != 4'hF) ? `GB_RESP_SLVERR : `GB_RESP_OKAY);
  wire write_ok = do_write && (write_resp == `GB_RESP_OKAY);

  // Decode register writes
  wire wr_global = write_ok && (aw_addr_reg[11:7] == 5'b00000);
  wire wr_queue = write_ok && (aw_addr_reg[11:7] == 5'b00010);
  wire wr_ring = write_ok && (aw_addr_reg[11:7] == 5'b00100);
  wire [1:0] wr_queue_sel = aw_addr_reg[6:5];
  wire [4:0] wr_queue_off = aw_addr_reg[4:0];
  wire wr_irq_status = wr_global && (aw_addr_reg[6:0] == 7'h10);
  wire wr_irq_enable = wr_global && (aw_addr_reg[6:0] == 7'h14);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      aw_addr_reg <= {`GB_LITE_ADDR_W{1'b0}};
      w_held_reg  <= 1'b0;
      w_data_reg  <= {`GB_LITE_DATA_W{1'b0}};
      w_strb_reg  <= 4'd0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= 2'd0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_addr_reg <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end
      if (do_write) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= 1'b1;
        bresp_reg   <= write_resp;
      end
      if (bvalid_reg && s_axil_bready) bvalid_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters and interrupt

  reg  [      63:0] cycle_reg;
  reg  [      63:0] ntt_busy_reg;
  reg  [      63:0] idle_reg;
  reg  [      31:0] jobs_reg;
  reg  [       3:0] irq_status_reg;
  reg  [       3:0] irq_enable_reg;

  wire [Queues-1:0] stopped_pulse;
  wire              written_irq;
  wire              written_error;
  wire              written_job_ok;
  wire              ring_full_wait;
  wire [       3:0] irq_set;

  assign irq_set[`GB_IRQ_RECORD] = written_irq;
  assign irq_set[`GB_IRQ_ERROR] = written_error;
  assign irq_set[`GB_IRQ_STOPPED] = |stopped_pulse;
  assign irq_set[`GB_IRQ_RING_FULL] = ring_full_wait;
  assign irq = rst_n && |(irq_status_reg & irq_enable_reg);
  assign cycle = cycle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_reg <= 64'd0;
      ntt_busy_reg <= 64'd0;
      idle_reg <= 64'd0;
      jobs_reg <= 32'd0;
      irq_status_reg <= 4'd0;
      irq_enable_reg <= 4'd0;
    end else begin
      cycle_reg <= cycle_reg + 1'b1;
      if (ntt_busy) ntt_busy_reg <= ntt_busy_reg + 1'b1;
      if (dp_idle) idle_reg <= idle_reg + 1'b1;
      if (written_job_ok) jobs_reg <= jobs_reg + 1'b1;
      irq_status_reg <= (irq_status_reg & ~(wr_irq_status ? w_data_reg[3:0] : 4'd0)) | irq_set;
      if (wr_irq_enable) irq_enable_reg <= w_data_reg[3:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Queues

  wire [      Queues-1:0] fetch_req;
  wire [   Queues*64-1:0] fetch_addr;
  wire [      Queues-1:0] fetch_take;
  wire [      Queues-1:0] fetch_rsp;
  wire [      Queues-1:0] launch_ready;
  wire [    Queues*2-1:0] launch_kind;
  wire [Queues*DescW-1:0] launch_desc;
  wire [      Queues-1:0] launch_fire;
  wire [      Queues-1:0] abort_pulse;
  wire [      Queues-1:0] own_valid;
  wire [ Queues*RecW-1:0] own_record;
  wire [      Queues-1:0] own_irq;
  wire [      Queues-1:0] own_take;
  wire [      Queues-1:0] rec_busy;
  wire [   Queues*64-1:0] q_base;
  wire [    Queues*5-1:0] q_size;
  wire [   Queues*32-1:0] q_prod;
  wire [   Queues*32-1:0] q_cons;
  wire [    Queues*5-1:0] q_status;
  wire [            63:0] s_base;
  wire [             4:0] s_size;
  wire [            31:0] s_prod;
  wire [            31:0] s_cons;

  reg                     fetch_active_reg;
  reg                     fetch_req_reg;
  reg  [             1:0] fetch_owner_reg;
  reg  [            63:0] fetch_addr_reg;
  reg  [             1:0] fetch_rr_reg;
  reg                     fetch_pick_found;
  reg  [             1:0] fetch_pick;
  reg  [             1:0] fetch_index;

  genvar gq;
  generate
    for (gq = 0; gq < Queues; gq = gq + 1) begin : g_queue
      gb_cmd_queue #(
          .QUEUE_ID(gq)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .cycle(cycle_reg),
          .wr_base_lo(wr_queue && (wr_queue_sel == gq) && (wr_queue_off == 5'h00)),
          .wr_base_hi(wr_queue && (wr_queue_sel == gq) && (wr_queue_off == 5'h04)),
          .wr_size(wr_queue && (wr_queue_sel == gq) && (wr_queue_off == 5'h08)),
          .wr_prod(wr_queue && (wr_queue_sel == gq) && (wr_queue_off == 5'h0C)),
          .wr_ctrl(wr_queue && (wr_queue_sel == gq) && (wr_queue_off == 5'h14)),
          .wr_data(w_data_reg),
          .ring_ready(s_size != 5'd0),
          .base(q_base[gq*64+:64]),
          .size(q_size[gq*5+:5]),
          .prod(q_prod[gq*32+:32]),
          .cons(q_cons[gq*32+:32]),
          .status(q_status[gq*5+:5]),
          .fetch_req(fetch_req[gq]),
          .fetch_addr(fetch_addr[gq*64+:64]),
          .fetch_grant(fetch_take[gq]),
          .fetch_rsp_valid(fetch_rsp[gq]),
          .fetch_rsp_data(desc_rsp_data),
          .fetch_rsp_resp(desc_rsp_resp),
          .ctx_free(ctx_free),
          .queue_busy(queue_busy[gq]),
          .launch_ready(launch_ready[gq]),
          .launch_kind(launch_kind[gq*2+:2]),
          .launch_desc(launch_desc[gq*DescW+:DescW]),
          .launch_fire(launch_fire[gq]),
          .abort_pulse(abort_pulse[gq]),
          .load_done_valid(load_done_valid && (load_done_queue == gq)),
          .load_done_status(load_done_status),
          .load_done_detail(load_done_detail),
          .load_done_gen(load_done_gen),
          .own_valid(own_valid[gq]),
          .own_record(own_record[gq*RecW+:RecW]),
          .own_irq(own_irq[gq]),
          .own_take(own_take[gq]),
          .rec_busy(rec_busy[gq]),
          .stopped_pulse(stopped_pulse[gq])
      );
      assign fetch_take[gq] = !fetch_active_reg && fetch_pick_found && (fetch_pick == gq);
      assign fetch_rsp[gq]  = desc_rsp_valid && fetch_active_reg && (fetch_owner_reg == gq);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Descriptor fetch, one at a time, round robin

  integer fi;
  always @(*) begin
    fetch_pick_found = 1'b0;
    fetch_pick = fetch_rr_reg;
    fetch_index = fetch_rr_reg;
    for (fi = 0; fi < Queues; fi = fi + 1) begin
      fetch_index = fetch_rr_reg + fi[1:0];
      if (!fetch_pick_found && fetch_req[fetch_index]) begin
        fetch_pick_found = 1'b1;
        fetch_pick = fetch_index;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_active_reg <= 1'b0;
      fetch_req_reg <= 1'b0;
      fetch_owner_reg <= 2'd0;
      fetch_addr_reg <= 64'd0;
      fetch_rr_reg <= 2'd0;
    end else begin
      if (!fetch_active_reg && fetch_pick_found) begin
        fetch_active_reg <= 1'b1;
        fetch_req_reg <= 1'b1;
        fetch_owner_reg <= fetch_pick;
        fetch_addr_reg <= fetch_addr[fetch_pick*64+:64];
        fetch_rr_reg <= fetch_pick + 1'b1;
      end
      if (desc_req_valid && desc_req_ready) fetch_req_reg <= 1'b0;
      if (fetch_active_reg && desc_rsp_valid) fetch_active_reg <= 1'b0;
    end
  end

  assign desc_req_valid = rst_n && fetch_req_reg;
  assign desc_req_addr  = fetch_addr_reg;

  // ---------------------------------------------------------------------------
  // Launch, round robin, holding an offer until it is taken

  reg           lock_reg;
  reg     [1:0] lock_queue_reg;
  reg     [1:0] launch_rr_reg;
  reg           pick_found;
  reg     [1:0] pick;
  reg     [1:0] pick_index;
  integer       li;
  always @(*) begin
    pick_found = 1'b0;
    pick = launch_rr_reg;
    pick_index = launch_rr_reg;
    if (lock_reg && launch_ready[lock_queue_reg]) begin
      pick_found = 1'b1;
      pick = lock_queue_reg;
    end else begin
      for (li = 0; li < Queues; li = li + 1) begin
        pick_index = launch_rr_reg + li[1:0];
        if (!pick_found && launch_ready[pick_index]) begin
          pick_found = 1'b1;
          pick = pick_index;
        end
      end
    end
  end

  wire [1:0] pick_kind = launch_kind[pick*2+:2];
  wire [DescW-1:0] pick_desc = launch_desc[pick*DescW+:DescW];
  wire launch_go = pick_found && ((pick_kind == KindJob) ? job_ready :
      ((pick_kind == KindLoad) ? load_ready : 1'b1));

  assign job_valid  = rst_n && pick_found && (pick_kind == KindJob);
  assign job_desc   = pick_desc;
  assign job_queue  = pick;
  assign job_index  = q_cons[pick*32+:32];
  assign load_valid = rst_n && pick_found && (pick_kind == KindLoad);
  assign load_queue = pick;
  assign load_slot  = pick_desc[`GB_DESC_SLOT];
  assign load_addr  = pick_desc[`GB_DESC_IMAGE];

  genvar gl;
  generate
    for (gl = 0; gl < Queues; gl = gl + 1) begin : g_launch
      assign launch_fire[gl] = launch_go && (pick == gl);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg <= 1'b0;
      lock_queue_reg <= 2'd0;
      launch_rr_reg <= 2'd0;
    end else begin
      lock_reg <= pick_found && !launch_go;
      lock_queue_reg <= pick;
      if (launch_go) launch_rr_reg <= pick + 1'b1;
    end
  end

  // Forward aborts
  reg [1:0] abort_index;
  integer ai;
  always @(*) begin
    abort_index = 2'd0;
    for (ai = 0; ai < Queues; ai = ai + 1) begin
      if (abort_pulse[ai]) abort_index = ai[1:0];
    end
  end
  assign abort_valid = rst_n && |abort_pulse;
  assign abort_queue = abort_index;

  // ---------------------------------------------------------------------------
  // Records, round robin over own records and completions

  // Sum the pointer and the step in four bits, because a three-bit sum wraps at
  // 8 and skips queue 3 when the pointer is 4.
  localparam integer Sources = Queues + 1;
  reg     [        2:0] rec_rr_reg;
  reg                   rec_found;
  reg     [        2:0] rec_pick;
  reg     [        3:0] rec_step;
  reg     [        2:0] rec_index;
  wire    [Sources-1:0] rec_req = {cpl_valid, own_valid};
  integer               ri;
  always @(*) begin
    rec_found = 1'b0;
    rec_pick  = 3'd0;
    rec_step  = 4'd0;
    rec_index = 3'd0;
    for (ri = 0; ri < Sources; ri = ri + 1) begin
      rec_step  = {1'b0, rec_rr_reg} + ri[3:0];
      rec_index = (rec_step >= Sources[3:0]) ? rec_step[2:0] - Sources[2:0] : rec_step[2:0];
      if (!rec_found && rec_req[rec_index]) begin
        rec_found = 1'b1;
        rec_pick  = rec_index;
      end
    end
  end

  wire rec_ready;
  wire rec_from_cpl = (rec_pick == Queues[2:0]);
  wire [RecW-1:0] rec_data = rec_from_cpl ? cpl_record[RecW-1:0] : own_record[rec_pick[1:0]*RecW+:RecW];
  wire [1:0] rec_queue = rec_from_cpl ? cpl_queue : rec_pick[1:0];
  wire rec_irq = rec_from_cpl ? cpl_irq : own_irq[rec_pick[1:0]];

  assign cpl_ready = rec_ready && rec_found && rec_from_cpl;

  genvar go;
  generate
    for (go = 0; go < Queues; go = go + 1) begin : g_own
      assign own_take[go] = rec_ready && rec_found && (rec_pick == go);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_rr_reg <= 3'd0;
    end else if (rec_ready && rec_found) begin
      rec_rr_reg <= (rec_pick == Queues[2:0]) ? 3'd0 : rec_pick + 1'b1;
    end
  end

  gb_cmd_stat u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .wr_base_lo(wr_ring && (aw_addr_reg[6:0] == 7'h00)),
      .wr_base_hi(wr_ring && (aw_addr_reg[6:0] == 7'h04)),
      .wr_size(wr_ring && (aw_addr_reg[6:0] == 7'h08)),
      .wr_cons(wr_ring && (aw_addr_reg[6:0] == 7'h10)),
      .wr_data(w_data_reg),
      .base(s_base),
      .size(s_size),
      .prod(s_prod),
      .cons(s_cons),
      .rec_valid(rec_found),
      .rec_ready(rec_ready),
      .rec_data(rec_data),
      .rec_queue(rec_queue),
      .rec_irq(rec_irq),
      .rec_busy(rec_busy),
      .stat_req_valid(stat_req_valid),
      .stat_req_ready(stat_req_ready),
      .stat_req_addr(stat_req_addr),
      .stat_req_data(stat_req_data),
      .stat_done_valid(stat_done_valid),
      .stat_done_resp(stat_done_resp),
      .written_irq(written_irq),
      .written_error(written_error),
      .written_job_ok(written_job_ok),
      .ring_full_wait(ring_full_wait)
  );

  // ---------------------------------------------------------------------------
  // Register reads

  reg  [31:0] read_value;
  wire [ 1:0] rd_queue = s_axil_araddr[6:5];
  wire [ 2:0] rd_slot = s_axil_araddr[6:4];
  always @(*) begin
    read_value = 32'd0;
    case (s_axil_araddr[11:7])
      5'b00000: begin
        case (s_axil_araddr[6:0])
          7'h00:   read_value = `GB_ID_VALUE;
          7'h04:   read_value = ConfigValue;
          7'h10:   read_value = {28'd0, irq_status_reg};
          7'h14:   read_value = {28'd0, irq_enable_reg};
          7'h20:   read_value = cycle_reg[31:0];
          7'h24:   read_value = cycle_reg[63:32];
          7'h28:   read_value = ntt_busy_reg[31:0];
          7'h2C:   read_value = ntt_busy_reg[63:32];
          7'h30:   read_value = idle_reg[31:0];
          7'h34:   read_value = idle_reg[63:32];
          7'h38:   read_value = jobs_reg;
          default: read_value = 32'd0;
        endcase
      end
      5'b00010: begin
        case (s_axil_araddr[4:0])
          5'h00:   read_value = q_base[rd_queue*64+:32];
          5'h04:   read_value = q_base[rd_queue*64+32+:32];
          5'h08:   read_value = {27'd0, q_size[rd_queue*5+:5]};
          5'h0C:   read_value = q_prod[rd_queue*32+:32];
          5'h10:   read_value = q_cons[rd_queue*32+:32];
          5'h18:   read_value = {27'd0, q_status[rd_queue*5+:5]};
          default: read_value = 32'd0;
        endcase
      end
      5'b00100: begin
        case (s_axil_araddr[6:0])
          7'h00:   read_value = s_base[31:0];
          7'h04:   read_value = s_base[63:32];
          7'h08:   read_value = {27'd0, s_size};
          7'h0C:   read_value = s_prod;
          7'h10:   read_value = s_cons;
          default: read_value = 32'd0;
        endcase
      end
      5'b00110: begin
        case (s_axil_araddr[3:0])
          4'h0: read_value = {16'd0, slot_state[rd_slot*64+:16]};
          4'h4: read_value = slot_state[rd_slot*64+32+:32];
          default: read_value = 32'd0;
        endcase
      end
      default: read_value = 32'd0;
    endcase
  end

  wire [1:0] read_resp = access_resp(s_axil_araddr);

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rdata_reg  <= 32'd0;
      rresp_reg  <= 2'd0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= (read_resp == `GB_RESP_OKAY) ? read_value : 32'd0;
        rresp_reg  <= read_resp;
      end else if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

endmodule
