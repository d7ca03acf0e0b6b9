// Mweru-SpMV command processor

`include "mw_defs.vh"

module mw_cmd #(
    parameter LANES        = 16,
    parameter RD_PORTS     = 8,
    parameter TILE_ENTRIES = 16384,
    parameter UNITS        = LANES + 6
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [  `MW_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `MW_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire [  `MW_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq,
    input  wire                        qreq_n,
    output wire                        qaccept_n,
    output wire                        qdeny,
    output wire                        qactive,
    output wire                        m_dsc_req_valid,
    input  wire                        m_dsc_req_ready,
    output wire [  `MW_AXI_ADDR_W-1:0] m_dsc_req_addr,
    input  wire                        s_dsc_rsp_valid,
    output wire                        s_dsc_rsp_ready,
    input  wire [  `MW_AXI_DATA_W-1:0] s_dsc_rsp_data,
    input  wire                        s_dsc_rsp_err,
    input  wire                        s_dsc_rsp_last,
    output wire                        m_job_valid,
    input  wire                        m_job_ready,
    output wire [    `MW_JOB_ID_W-1:0] m_job_id,
    output wire [                31:0] m_job_tag,
    output wire                        m_job_prec,
    output wire                        m_job_fmt,
    output wire [       `MW_DIM_W-1:0] m_job_m,
    output wire [       `MW_DIM_W-1:0] m_job_n,
    output wire [       `MW_DIM_W-1:0] m_job_h,
    output wire [       `MW_DIM_W-1:0] m_job_w,
    output wire [        `MW_FP_W-1:0] m_job_alpha,
    output wire [        `MW_FP_W-1:0] m_job_beta,
    output wire [  `MW_AXI_ADDR_W-1:0] m_job_xaddr,
    output wire [  `MW_AXI_ADDR_W-1:0] m_job_yaddr,
    output wire [  `MW_AXI_ADDR_W-1:0] m_job_ltaddr,
    output wire [  `MW_AXI_ADDR_W-1:0] m_job_ttaddr,
    input  wire                        s_end_valid,
    output wire                        s_end_ready,
    input  wire [    `MW_JOB_ID_W-1:0] s_end_id,
    input  wire [    `MW_STATUS_W-1:0] s_end_status,
    input  wire [                 7:0] s_end_unit,
    input  wire [    `MW_DETAIL_W-1:0] s_end_detail,
    input  wire [                63:0] s_end_nnz,
    output wire                        m_abort_req,
    output wire [    `MW_STATUS_W-1:0] m_abort_status,
    input  wire                        s_fatal,
    input  wire                        s_abort,
    output wire                        m_rec_valid,
    input  wire                        m_rec_ready,
    output wire [  `MW_AXI_ADDR_W-1:0] m_rec_addr,
    output wire [  `MW_AXI_DATA_W-1:0] m_rec_data,
    input  wire                        s_rec_bvalid,
    input  wire                        s_rec_berr,
    input  wire                        s_wr_head_record,
    input  wire                        s_wr_head_slot,
    input  wire [                 1:0] s_wr_busy,
    input  wire [                 1:0] s_wr_error,
    input  wire [                95:0] s_wr_err_addr,
    output wire [                 1:0] m_wr_clear,
    // counter events
    input  wire [        RD_PORTS-1:0] s_rd_beats,
    input  wire                        s_wr_beat,
    input  wire [           LANES-1:0] s_lane_busy,
    input  wire [LANES*`MW_LCYC_W-1:0] s_lane_class,
    // SECDED
    input  wire [   `MW_ECC_CNT_W-1:0] s_xecc_corr,
    input  wire [   `MW_ECC_CNT_W-1:0] s_yecc_corr,
    input  wire [   `MW_ECC_CNT_W-1:0] s_xecc_uncorr,
    input  wire [   `MW_ECC_CNT_W-1:0] s_yecc_uncorr,
    input  wire                        s_xecc_err,
    input  wire                        s_yecc_err,
    input  wire                        s_xinject_done,
    input  wire                        s_yinject_done,
    output wire [                 1:0] m_xecc_inject,
    output wire [                 1:0] m_yecc_inject,
    output wire [   `MW_ECC_BIT_W-1:0] m_ecc_inject_bit0,
    output wire [   `MW_ECC_BIT_W-1:0] m_ecc_inject_bit1,
    output wire [       `MW_ROW_W-1:0] m_ecc_inject_entry,
    output wire [                31:0] axi_attr,
    output wire [                31:0] timeout,
    output wire                        sleep_en,
    input  wire                        s_rd_idle,
    input  wire                        s_wr_idle,
    // Transfer watch progress and the stop
    input  wire                        s_dsc_port_step,
    input  wire                        s_wr_port_step,
    output wire                        m_stop,
    // Unit clock enables
    input  wire [           UNITS-1:0] s_unit_idle,
    input  wire [           UNITS-1:0] s_unit_wake,
    input  wire                        s_lanes_idle,
    output wire [           UNITS-1:0] m_unit_en
);

  localparam AW = `MW_AXI_ADDR_W;
  localparam IW = `MW_RING_IDX_W;
  localparam SW = `MW_STATUS_W;
  localparam RQ_DEPTH = 4;
  localparam RQ_PTR_W = 2;
  localparam RQ_CNT_W = 3;
  localparam [RQ_CNT_W-1:0] RQ_FULL = RQ_DEPTH;

  // Register file wires
  wire ctrl_enable;
  wire resume_write;
  wire [AW-1:0] dring_base;
  wire [IW-1:0] dring_prod;
  wire [IW-1:0] dring_cons;
  wire [AW-1:0] cring_base;
  wire [IW-1:0] cring_size;
  wire [IW-1:0] cring_wr;
  wire [IW-1:0] cring_rd;

  // Descriptor holder wires
  wire dsc_idle;
  wire dsc_fetching;
  wire hold_valid;
  wire [SW-1:0] hold_status;
  wire [63:0] hold_detail;
  wire [31:0] hold_tag;
  wire hold_fence;
  wire hold_irq;

  // SECDED wires
  wire [3:0] ecc_inject;

  // Power manager wires
  wire run_allowed;
  wire accepted;

  // Job and record state
  reg job_valid_reg;
  reg [`MW_JOB_ID_W-1:0] job_id_reg;
  reg dp_active_reg;
  reg [RQ_PTR_W-1:0] dp_index_reg;
  reg dp_slot_reg;
  reg [63:0] dp_cycles_reg;
  reg [1:0] jobs_open_reg;
  reg [1:0] slot_open_reg;
  reg [1:0] slot_ended_reg;
  reg halted_reg;
  reg fatal_reg;
  reg resume_pend_reg;
  reg abort_req_reg;
  reg [SW-1:0] abort_status_reg;
  reg cring_room_reg;

  // Record queue, in ring order
  reg [31:0] rq_tag[0:RQ_DEPTH-1];
  reg [SW-1:0] rq_status[0:RQ_DEPTH-1];
  reg [7:0] rq_unit[0:RQ_DEPTH-1];
  reg [63:0] rq_detail[0:RQ_DEPTH-1];
  reg [63:0] rq_cycles[0:RQ_DEPTH-1];
  reg [63:0] rq_nnz[0:RQ_DEPTH-1];
  reg [RQ_DEPTH-1:0] rq_irq_reg;
  reg [RQ_DEPTH-1:0] rq_job_reg;
  reg [RQ_DEPTH-1:0] rq_slot_reg;
  reg [RQ_DEPTH-1:0] rq_ended_reg;
  reg [RQ_PTR_W-1:0] rq_head_reg;
  reg [RQ_PTR_W-1:0] rq_tail_reg;
  reg [RQ_CNT_W-1:0] rq_count_reg;

  // Record write state
  reg rec_valid_reg;
  reg rec_wait_reg;
  reg [AW-1:0] rec_addr_reg;
  reg [`MW_AXI_DATA_W-1:0] rec_data_reg;
  reg [SW-1:0] rec_status_reg;
  reg rec_irq_reg;
  reg rec_job_reg;
  reg [1:0] wr_clear_reg;

  // Tags of the jobs in the two write slots
  reg [31:0] slot_tag_reg[0:1];

  // Watch wires
  wire [1:0] watch_expired;
  wire desc_expired = watch_expired[0];
  wire write_expired = watch_expired[1];

  // Handshakes
  wire job_fire = m_job_valid && m_job_ready;
  wire end_fire = s_end_valid && s_end_ready;
  wire rec_fire = m_rec_valid && m_rec_ready;
  wire rec_b = rec_wait_reg && s_rec_bvalid && !fatal_reg;
  wire rec_b_ok = rec_b && !s_rec_berr;
  wire rec_b_err = rec_b && s_rec_berr;

  // Ring state
  wire ring_empty = (dring_prod == dring_cons);
  wire rq_empty = (rq_count_reg == {RQ_CNT_W{1'b0}});
  wire rq_full = (rq_count_reg == RQ_FULL);
  wire busy = dp_active_reg || !rq_empty;
  wire stopped = halted_reg || fatal_reg || !ctrl_enable;

  // Start or discard the held descriptor
  wire hold_ok = (hold_status == `MW_ST_OK);
  wire fence_clear = !hold_fence || rq_empty;
  wire job_offer = hold_valid && hold_ok && !job_valid_reg && !dp_active_reg &&
      !stopped && run_allowed && (jobs_open_reg != 2'd2) && fence_clear && !rq_full;
  wire invalid_push = hold_valid && !hold_ok && !stopped && !rq_full;
  wire hold_drop = stopped && !job_valid_reg;
  wire hold_take = job_fire || invalid_push;
  wire fetch_allowed = dsc_idle && !stopped && run_allowed && !ring_empty && cring_room_reg;

  // Watch write errors of open jobs
  wire own_write_error = dp_active_reg && s_wr_error[dp_slot_reg];
  wire [1:0] ended_error = s_wr_error & slot_open_reg & slot_ended_reg;
  wire prior_write_error = dp_active_reg && (|ended_error);
  wire any_write_error = |(s_wr_error & slot_open_reg);

  // Pick the head record
  wire [RQ_PTR_W-1:0] head = rq_head_reg;
  wire head_slot = rq_slot_reg[head];
  wire head_ready = !rq_empty && !rec_valid_reg && !rec_wait_reg && !fatal_reg &&
      (!rq_job_reg[head] || (rq_ended_reg[head] && !s_wr_busy[head_slot]));
  wire head_write_error = rq_job_reg[head] && s_wr_error[head_slot];
  wire [SW-1:0] head_status = (rq_status[head] == `MW_ST_OK && head_write_error) ?
      `MW_ST_WRITE_ERROR : rq_status[head];

  // Give a write error the address of the slot's first failed burst
  wire [63:0] head_detail = (head_status == `MW_ST_WRITE_ERROR && head_write_error) ?
      {16'd0, s_wr_err_addr[head_slot*AW+:AW]} : rq_detail[head];

  // Halt and resume
  // Halt as soon as the sequencer starts an abort, not only when the job ends,
  // so that software sees the halt while the drain is still waiting
  wire halt_event = !fatal_reg && ((end_fire && s_end_status != `MW_ST_OK) || invalid_push ||
      any_write_error || (head_ready && head_status != `MW_ST_OK) || s_abort);
  wire resume_apply = resume_pend_reg && !busy && run_allowed && !halt_event && !fatal_reg;
  wire fatal_from_seq = s_fatal && !fatal_reg;
  wire fatal_set = fatal_from_seq || rec_b_err || (!fatal_reg && (write_expired || desc_expired));

  // Name the cause of a fatal stop
  // The first cause in this order wins when several meet in one cycle. A
  // descriptor that never returned its first beat has no tag yet, so its stop
  // gives the ring index, which does not move while the read is in flight.
  reg [31:0] fatal_tag;
  reg [`MW_FATAL_SOURCE_W-1:0] fatal_source;
  reg [SW-1:0] fatal_status;

  always @(*) begin
    if (fatal_from_seq) begin
      fatal_tag    = rq_tag[dp_index_reg];
      fatal_source = `MW_FSRC_JOB;
      fatal_status = s_end_status;
    end else if (rec_b_err) begin
      fatal_tag    = rq_tag[head];
      fatal_source = `MW_FSRC_WRITE;
      fatal_status = `MW_ST_WRITE_ERROR;
    end else if (write_expired) begin
      fatal_tag    = s_wr_head_record ? rq_tag[head] : slot_tag_reg[s_wr_head_slot];
      fatal_source = `MW_FSRC_WRITE;
      fatal_status = `MW_ST_TIMEOUT;
    end else begin
      fatal_tag    = {{(32 - IW) {1'b0}}, dring_cons};
      fatal_source = `MW_FSRC_DESC;
      fatal_status = `MW_ST_TIMEOUT;
    end
  end

  // Judge quiescence
  // A resume that is written but not yet applied counts as running, so a
  // request that arrives before it is applied is denied.
  wire parked = (halted_reg && !resume_pend_reg) || fatal_reg || !ctrl_enable;
  wire quiet = !busy && !rec_valid_reg && !rec_wait_reg && dsc_idle && !job_valid_reg &&
      (ring_empty || parked) && s_rd_idle && s_wr_idle && !fatal_reg;
  wire datapath_idle = !busy && !rec_valid_reg && !rec_wait_reg && dsc_idle && !job_valid_reg &&
      s_rd_idle && s_wr_idle;
  wire work_pending = busy || !dsc_idle || (!ring_empty && !parked) || fatal_reg;

  // Check completion slot room
  wire [IW:0] held_records = (cring_wr >= cring_rd) ? {1'b0, cring_wr} - {1'b0, cring_rd} :
      {1'b0, cring_wr} + {1'b0, cring_size} - {1'b0, cring_rd};
  wire [IW+1:0] claimed = {1'b0, held_records} + {{(IW + 2 - RQ_CNT_W) {1'b0}}, rq_count_reg} +
      {{(IW + 1) {1'b0}}, !dsc_idle} + {{IW{1'b0}}, 2'd2};

  // Sequence jobs and records
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg    <= 1'b0;
      job_id_reg       <= {`MW_JOB_ID_W{1'b0}};
      dp_active_reg    <= 1'b0;
      dp_index_reg     <= {RQ_PTR_W{1'b0}};
      dp_slot_reg      <= 1'b0;
      jobs_open_reg    <= 2'd0;
      slot_open_reg    <= 2'd0;
      slot_ended_reg   <= 2'd0;
      halted_reg       <= 1'b0;
      fatal_reg        <= 1'b0;
      resume_pend_reg  <= 1'b0;
      abort_req_reg    <= 1'b0;
      abort_status_reg <= `MW_ST_OK;
      cring_room_reg   <= 1'b0;
      rq_irq_reg       <= {RQ_DEPTH{1'b0}};
      rq_job_reg       <= {RQ_DEPTH{1'b0}};
      rq_slot_reg      <= {RQ_DEPTH{1'b0}};
      rq_ended_reg     <= {RQ_DEPTH{1'b0}};
      rq_head_reg      <= {RQ_PTR_W{1'b0}};
      rq_tail_reg      <= {RQ_PTR_W{1'b0}};
      rq_count_reg     <= {RQ_CNT_W{1'b0}};
      rec_valid_reg    <= 1'b0;
      rec_wait_reg     <= 1'b0;
      rec_status_reg   <= `MW_ST_OK;
      rec_irq_reg      <= 1'b0;
      rec_job_reg      <= 1'b0;
      wr_clear_reg     <= 2'd0;
    end else begin
      cring_room_reg <= (claimed <= {2'b00, cring_size});
      wr_clear_reg   <= 2'd0;

      // Offer and hand off
      if (job_offer) job_valid_reg <= 1'b1;
      if (job_fire) begin
        job_valid_reg                 <= 1'b0;
        job_id_reg                    <= job_id_reg + 1'b1;
        dp_active_reg                 <= 1'b1;
        dp_index_reg                  <= rq_tail_reg;
        dp_slot_reg                   <= job_id_reg[0];
        slot_open_reg[job_id_reg[0]]  <= 1'b1;
        slot_ended_reg[job_id_reg[0]] <= 1'b0;
      end

      // Queue records
      if (hold_take) begin
        rq_irq_reg[rq_tail_reg]   <= hold_irq;
        rq_job_reg[rq_tail_reg]   <= job_fire;
        rq_slot_reg[rq_tail_reg]  <= job_id_reg[0];
        rq_ended_reg[rq_tail_reg] <= !job_fire;
        rq_tail_reg               <= rq_tail_reg + 1'b1;
      end

      // Take the job end
      if (end_fire) begin
        dp_active_reg               <= 1'b0;
        rq_ended_reg[dp_index_reg]  <= 1'b1;
        slot_ended_reg[dp_slot_reg] <= 1'b1;
        abort_req_reg               <= 1'b0;
      end else if (dp_active_reg && !abort_req_reg) begin
        if (own_write_error || fatal_reg) begin
          abort_req_reg    <= 1'b1;
          abort_status_reg <= `MW_ST_WRITE_ERROR;
        end else if (prior_write_error) begin
          abort_req_reg    <= 1'b1;
          abort_status_reg <= `MW_ST_PRIOR_WRITE_ERROR;
        end
      end

      // Issue the head record
      if (head_ready) begin
        rec_valid_reg  <= 1'b1;
        rec_status_reg <= head_status;
        rec_irq_reg    <= rq_irq_reg[head];
        rec_job_reg    <= rq_job_reg[head];
      end
      if (rec_fire) begin
        rec_valid_reg <= 1'b0;
        rec_wait_reg  <= 1'b1;
        if (rec_job_reg) begin
          wr_clear_reg[head_slot]   <= 1'b1;
          slot_open_reg[head_slot]  <= 1'b0;
          slot_ended_reg[head_slot] <= 1'b0;
        end
      end

      // Retire on the write response
      if (rec_b) rec_wait_reg <= 1'b0;
      if (rec_b_ok) begin
        rq_head_reg <= rq_head_reg + 1'b1;
        if (rec_job_reg) jobs_open_reg <= jobs_open_reg - 1'b1;
      end
      if (job_fire) jobs_open_reg <= jobs_open_reg + 1'b1 - {1'b0, rec_b_ok && rec_job_reg};

      if (hold_take && !rec_b_ok) rq_count_reg <= rq_count_reg + 1'b1;
      else if (rec_b_ok && !hold_take) rq_count_reg <= rq_count_reg - 1'b1;

      // Halt, resume and stop
      if (halt_event) halted_reg <= 1'b1;
      else if (resume_apply) halted_reg <= 1'b0;
      if (resume_apply) resume_pend_reg <= 1'b0;
      else if (resume_write && halted_reg && !fatal_reg) resume_pend_reg <= 1'b1;
      if (fatal_set) fatal_reg <= 1'b1;
    end
  end

  // Store record status
  // Reset the status of every entry, because the halt logic compares the head
  // entry's status in every cycle and masks the result with the queue count.
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < RQ_DEPTH; entry = entry + 1) rq_status[entry] <= `MW_ST_OK;
    end else begin
      if (hold_take) rq_status[rq_tail_reg] <= hold_status;
      if (end_fire) rq_status[dp_index_reg] <= s_end_status;
    end
  end

  // Store record fields
  always @(posedge clk) begin
    if (hold_take) begin
      rq_tag[rq_tail_reg]    <= hold_tag;
      rq_unit[rq_tail_reg]   <= 8'd0;
      rq_detail[rq_tail_reg] <= hold_detail;
      rq_cycles[rq_tail_reg] <= 64'd0;
      rq_nnz[rq_tail_reg]    <= 64'd0;
    end
    if (end_fire) begin
      rq_unit[dp_index_reg]   <= s_end_unit;
      rq_detail[dp_index_reg] <= s_end_detail;
      rq_cycles[dp_index_reg] <= dp_cycles_reg;
      rq_nnz[dp_index_reg]    <= s_end_nnz;
    end
  end

  // Keep the tag of each write slot's job
  always @(posedge clk) begin
    if (job_fire) slot_tag_reg[job_id_reg[0]] <= hold_tag;
  end

  // Count job cycles
  always @(posedge clk) begin
    if (!rst_n) dp_cycles_reg <= 64'd0;
    else if (job_fire) dp_cycles_reg <= 64'd1;
    else if (dp_active_reg) dp_cycles_reg <= dp_cycles_reg + 1'b1;
  end

  // Build the record
  always @(posedge clk) begin
    if (head_ready) begin
      rec_addr_reg <= cring_base + {{(AW - IW - 5) {1'b0}}, cring_wr, 5'd0};
      rec_data_reg <= {
        rq_nnz[head],
        rq_cycles[head],
        head_detail,
        1'b1,
        15'd0,
        rq_unit[head],
        head_status,
        rq_tag[head]
      };
    end
  end

  mw_cmd_regs #(
      .LANES       (LANES),
      .RD_PORTS    (RD_PORTS),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .accepted(accepted),
      .ctrl_enable(ctrl_enable),
      .sleep_en(sleep_en),
      .resume_write(resume_write),
      .dring_base(dring_base),
      .dring_prod(dring_prod),
      .dring_cons(dring_cons),
      .cring_base(cring_base),
      .cring_size(cring_size),
      .cring_wr(cring_wr),
      .cring_rd(cring_rd),
      .axi_attr(axi_attr),
      .timeout(timeout),
      .cons_advance(hold_take),
      .wr_advance(rec_b_ok),
      .irq_set({fatal_set, rec_b_ok && rec_status_reg != `MW_ST_OK, rec_b_ok && rec_irq_reg}),
      .stat_busy(busy || fatal_reg),
      .stat_halted(halted_reg),
      .stat_fatal(fatal_reg),
      .datapath_active(dp_active_reg),
      .last_status_valid(rec_b_ok),
      .last_status(rec_status_reg),
      .fatal_set(fatal_set),
      .fatal_tag(fatal_tag),
      .fatal_status({fatal_source, fatal_status}),
      .frozen(fatal_reg),
      .nnz_add_valid(end_fire && !fatal_reg),
      .nnz_add(s_end_nnz),
      .rd_beats(s_rd_beats),
      .wr_beat(s_wr_beat),
      .lane_busy(s_lane_busy),
      .lane_class(s_lane_class),
      .xecc_corr(s_xecc_corr),
      .yecc_corr(s_yecc_corr),
      .xecc_uncorr(s_xecc_uncorr),
      .yecc_uncorr(s_yecc_uncorr),
      .xecc_err(s_xecc_err),
      .yecc_err(s_yecc_err),
      .xinject_done(s_xinject_done),
      .yinject_done(s_yinject_done),
      .ecc_inject(ecc_inject),
      .ecc_inject_bit0(m_ecc_inject_bit0),
      .ecc_inject_bit1(m_ecc_inject_bit1),
      .ecc_inject_entry(m_ecc_inject_entry)
  );

  assign m_xecc_inject = ecc_inject[`MW_INJ_X_DOUBLE:`MW_INJ_X_SINGLE];
  assign m_yecc_inject = ecc_inject[`MW_INJ_Y_DOUBLE:`MW_INJ_Y_SINGLE];

  mw_cmd_dsc #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) u_dsc (
      .clk            (clk),
      .rst_n          (rst_n),
      .fetch_allowed  (fetch_allowed),
      .dring_base     (dring_base),
      .dring_cons     (dring_cons),
      .m_dsc_req_valid(m_dsc_req_valid),
      .m_dsc_req_ready(m_dsc_req_ready),
      .m_dsc_req_addr (m_dsc_req_addr),
      .s_dsc_rsp_valid(s_dsc_rsp_valid),
      .s_dsc_rsp_ready(s_dsc_rsp_ready),
      .s_dsc_rsp_data (s_dsc_rsp_data),
      .s_dsc_rsp_err  (s_dsc_rsp_err),
      .s_dsc_rsp_last (s_dsc_rsp_last),
      .idle           (dsc_idle),
      .fetching       (dsc_fetching),
      .hold_valid     (hold_valid),
      .hold_take      (hold_take),
      .hold_drop      (hold_drop),
      .hold_status    (hold_status),
      .hold_detail    (hold_detail),
      .hold_tag       (hold_tag),
      .hold_prec      (m_job_prec),
      .hold_fmt       (m_job_fmt),
      .hold_fence     (hold_fence),
      .hold_irq       (hold_irq),
      .hold_m         (m_job_m),
      .hold_n         (m_job_n),
      .hold_h         (m_job_h),
      .hold_w         (m_job_w),
      .hold_alpha     (m_job_alpha),
      .hold_beta      (m_job_beta),
      .hold_xaddr     (m_job_xaddr),
      .hold_yaddr     (m_job_yaddr),
      .hold_ltaddr    (m_job_ltaddr),
      .hold_ttaddr    (m_job_ttaddr)
  );

  mw_pwr #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_pwr (
      .clk             (clk),
      .rst_n           (rst_n),
      .qreq_n          (qreq_n),
      .qaccept_n       (qaccept_n),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .s_apb_psel      (s_apb_psel),
      .s_apb_pwrite    (s_apb_pwrite),
      .quiet           (quiet),
      .work_pending    (work_pending),
      .run_allowed     (run_allowed),
      .accepted        (accepted),
      .datapath_idle   (datapath_idle),
      .unit_idle       (s_unit_idle),
      .unit_wake       (s_unit_wake),
      .lanes_idle      (s_lanes_idle),
      .ecc_inject      (ecc_inject),
      .ecc_inject_bit0 (m_ecc_inject_bit0),
      .ecc_inject_bit1 (m_ecc_inject_bit1),
      .ecc_inject_entry(m_ecc_inject_entry),
      .unit_en         (m_unit_en)
  );

  // Watch the descriptor read and the write port
  mw_cmd_wdog #(
      .WATCHES(2)
  ) u_wdog (
      .clk    (clk),
      .rst_n  (rst_n),
      .timeout(timeout),
      .watch  ({!s_wr_idle, dsc_fetching}),
      .step   ({s_wr_port_step, s_dsc_port_step}),
      .expired(watch_expired)
  );

  // Drive outputs
  assign m_job_valid    = rst_n && job_valid_reg;
  assign m_job_id       = job_id_reg;
  assign m_job_tag      = hold_tag;
  assign s_end_ready    = rst_n && dp_active_reg;
  assign m_abort_req    = abort_req_reg;
  assign m_abort_status = abort_status_reg;
  assign m_rec_valid    = rst_n && rec_valid_reg;
  assign m_rec_addr     = rec_addr_reg;
  assign m_rec_data     = rec_data_reg;
  assign m_wr_clear     = wr_clear_reg;
  assign m_stop         = fatal_reg;

  // Tie off unused inputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_apb_pprot, s_end_id};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
