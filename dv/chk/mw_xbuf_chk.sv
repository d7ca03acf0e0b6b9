// x buffer checkers

`include "mw_defs.vh"

module mw_xbuf_chk #(
    parameter int LANES = 16,
    parameter int RD_PORTS = 8,
    parameter int TILE_ENTRIES = 16384,
    parameter int X_SLICES = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [               LANES-1:0] s_xreq_valid,
    input logic [               LANES-1:0] s_xreq_ready,
    input logic [   LANES*`MW_XADDR_W-1:0] s_xreq_addr,
    input logic [               LANES-1:0] m_xrsp_valid,
    input logic [               LANES-1:0] m_xrsp_ready,
    input logic [      LANES*`MW_FP_W-1:0] m_xrsp_data,
    input logic                            s_xload_fire,
    input logic [         `MW_XADDR_W-1:0] s_xload_count,
    input logic [         `MW_XADDR_W-1:0] s_xload_base,
    input logic [            RD_PORTS-1:0] s_xld_valid,
    input logic [            RD_PORTS-1:0] s_xld_ready,
    input logic [RD_PORTS*`MW_XADDR_W-1:0] s_xld_entry,
    input logic [          RD_PORTS*4-1:0] s_xld_count,
    input logic                            m_xload_done,
    input logic                            load_active_reg,
    input logic                            wait_valid_reg,
    input logic [         `MW_XADDR_W-1:0] s_xext_lo,
    input logic [         `MW_XADDR_W-1:0] s_xext_hi,
    input logic [            X_SLICES-1:0] sleep_reg,
    input logic [                     1:0] ecc_inject,
    input logic [                     1:0] inject_mode_reg,
    input logic                            m_inject_done,
    input logic [       `MW_ECC_CNT_W-1:0] m_ecc_corr,
    input logic                            m_ecc_err_valid,
    input logic [         `MW_XADDR_W-1:0] m_ecc_err_entry,
    input logic                            job_prec,
    input logic                            abort,
    input logic                            idle
);

  localparam int XA_W = `MW_XADDR_W;
  localparam int FP_W = `MW_FP_W;
  localparam int SLICE_SPAN = TILE_ENTRIES / X_SLICES;
  localparam int HALF = TILE_ENTRIES / 2;

  // Model the outstanding loads as a queue of two, running load first
  // A done pulse retires the head in the cycle it is seen, because the
  // waiting load takes over on the same edge.
  logic [           1:0] loads_q;
  logic [      XA_W-1:0] base_q     [2];
  logic [      XA_W-1:0] count_q    [2];
  logic [           1:0] loads_left;
  logic [      XA_W-1:0] run_base;
  logic [      XA_W-1:0] run_count;

  always_comb begin
    loads_left = loads_q - 2'(m_xload_done && loads_q != 0);
    run_base   = m_xload_done ? base_q[1] : base_q[0];
    run_count  = m_xload_done ? count_q[1] : count_q[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      loads_q <= 2'd0;
    end else begin
      loads_q <= loads_left + 2'(s_xload_fire);
      if (m_xload_done) begin
        base_q[0]  <= base_q[1];
        count_q[0] <= count_q[1];
      end
      if (s_xload_fire) begin
        base_q[loads_left[0]]  <= s_xload_base;
        count_q[loads_left[0]] <= s_xload_count;
      end
    end
  end

  function automatic bit meets_slice(input int slice, input logic [XA_W-1:0] base,
                                     input logic [XA_W-1:0] size);
    return int'(base) < (slice + 1) * SLICE_SPAN && int'(base) + int'(size) > slice * SLICE_SPAN;
  endfunction

  // A slice with an entry in either half's extent, or in a running or waiting
  // load, is awake from the next cycle
  genvar s;
  generate
    for (s = 0; s < X_SLICES; s = s + 1) begin : g_slice
      logic covered_reg;
      logic loading_reg;
      always_ff @(posedge clk) begin
        covered_reg <= (s * SLICE_SPAN < int'(s_xext_lo)) ||
            (s * SLICE_SPAN >= HALF && s * SLICE_SPAN - HALF < int'(s_xext_hi));
        loading_reg <= (loads_left != 2'd0 && meets_slice(s, run_base, run_count)) ||
            (loads_left == 2'd2 && meets_slice(s, base_q[1], count_q[1]));
      end
      a_extent_awake :
      assert property (@(posedge clk) disable iff (!rst_n) covered_reg |-> !sleep_reg[s])
      else $error("mw_xbuf_chk %m: slice %0d asleep inside the extents", s);
      a_load_awake :
      assert property (@(posedge clk) disable iff (!rst_n) loading_reg |-> !sleep_reg[s])
      else $error("mw_xbuf_chk %m: slice %0d asleep under a running or waiting load", s);
    end
  endgenerate

  // Load request and injection registers
  mw_en_probe #(
      .KIND ("datapath"),
      .WIDTH(2)
  ) u_en_probe (
      .clk  (clk),
      .en   ({s_xload_fire, ecc_inject != 2'b00}),
      .valid({s_xload_fire, ecc_inject != 2'b00})
  );

  // Nothing accepted or offered in reset
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> s_xreq_ready == 0 && s_xld_ready == 0)
  else $error("mw_xbuf_chk %m: ready in reset");
  a_no_return_in_reset :
  assert property (@(posedge clk) !rst_n |-> m_xrsp_valid == 0)
  else $error("mw_xbuf_chk %m: return valid in reset");

  function automatic bit inside_load(input logic [XA_W-1:0] entry, input logic [3:0] count,
                                     input logic [XA_W-1:0] base, input logic [XA_W-1:0] size);
    return entry >= base && int'(entry) + int'(count) <= int'(base) + int'(size);
  endfunction

  // Load requests within the tile, a second one only into the other half
  a_load_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_xload_fire |-> int'(s_xload_base) + int'(s_xload_count) <= TILE_ENTRIES)
  else $error("mw_xbuf_chk %m: load beyond the tile");
  a_load_two :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_xload_fire |-> loads_left < 2'd2 && !wait_valid_reg)
  else $error("mw_xbuf_chk %m: third load requested while two are outstanding");
  a_load_other_half :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_xload_fire && loads_left == 2'd1 |->
      (s_xload_base == XA_W'(0) || s_xload_base == XA_W'(HALF)) &&
      int'(s_xload_count) <= HALF && int'(run_count) <= HALF &&
      (s_xload_base >= XA_W'(HALF)) != (run_base >= XA_W'(HALF)))
  else $error("mw_xbuf_chk %m: second load at %0d meets the running load at %0d", s_xload_base,
              run_base);
  a_wait_model :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      wait_valid_reg == (loads_left == 2'd2) && load_active_reg == (loads_left != 2'd0))
  else $error("mw_xbuf_chk %m: load state disagrees with %0d outstanding loads", loads_left);
  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || abort) m_xload_done |-> loads_q != 2'd0)
  else $error("mw_xbuf_chk %m: done with no load outstanding");

  // Beats only inside a load
  a_beat_in_load :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_xld_valid != 0 |-> load_active_reg)
  else $error("mw_xbuf_chk %m: load beat with no load running");

  // Done pulses once, only for a running load
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_xload_done |=> !m_xload_done)
  else $error("mw_xbuf_chk %m: done longer than one cycle");
  c_load_waits :
  cover property (@(posedge clk) disable iff (!rst_n) m_xload_done && loads_q == 2'd2);
  a_done_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) m_xload_done |-> $past(load_active_reg))
  else $error("mw_xbuf_chk %m: done with no load");

  // Idle holds nothing
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> m_xrsp_valid == 0)
  else $error("mw_xbuf_chk %m: idle with a return pending");

  // Injection applied once per request, SECDED results in range
  localparam int ECC_BANKS = ((LANES + 7) / 8) * ((TILE_ENTRIES > `MW_SMALL_TILE) ? 16 : 8);

  a_inject_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_inject_done |=> !m_inject_done)
  else $error("mw_xbuf_chk %m: injection done longer than one cycle");
  a_inject_requested :
  assert property (@(posedge clk) disable iff (!rst_n) m_inject_done |-> $past(
      inject_mode_reg != 0
  ))
  else $error("mw_xbuf_chk %m: injection with none requested");
  a_corr_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(m_ecc_corr) <= ECC_BANKS)
  else $error("mw_xbuf_chk %m: %0d corrected words in one cycle", m_ecc_corr);
  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_ecc_err_valid |=> !m_ecc_err_valid)
  else $error("mw_xbuf_chk %m: uncorrectable report longer than one cycle");
  a_err_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ecc_err_valid |-> int'(m_ecc_err_entry) < TILE_ENTRIES)
  else $error("mw_xbuf_chk %m: uncorrectable entry %0d out of the tile", m_ecc_err_entry);

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      // Requests inside the tile
      a_req_range :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_xreq_valid[l] |-> int'(s_xreq_addr[l*XA_W+:XA_W]) < TILE_ENTRIES)
      else $error("mw_xbuf_chk %m: lane %0d address out of the tile", l);

      // Requests held until accepted
      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_xreq_valid[l] && !s_xreq_ready[l] |=> s_xreq_valid[l] &&
          $stable(
          s_xreq_addr[l*XA_W+:XA_W]
      ))
      else $error("mw_xbuf_chk %m: lane %0d request dropped while stalled", l);

      // Returns held until taken
      a_rsp_hold :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          m_xrsp_valid[l] && !m_xrsp_ready[l] |=> abort || (m_xrsp_valid[l] &&
          $stable(
          m_xrsp_data[l*FP_W+:FP_W]
      )))
      else $error("mw_xbuf_chk %m: lane %0d return dropped while stalled", l);
    end
  endgenerate

  genvar p;
  generate
    for (p = 0; p < RD_PORTS; p = p + 1) begin : g_port
      // Beats carry one to eight entries, four in binary64
      a_beat_count :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_xld_valid[p] |-> s_xld_count[p*4+:4] != 0 &&
          s_xld_count[p*4+:4] <= ((job_prec == `MW_PREC_B32) ? 8 : 4))
      else $error("mw_xbuf_chk %m: port %0d beat count %0d", p, s_xld_count[p*4+:4]);

      // Beats of the running load are written, those of a waiting one held
      a_beat_range :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_xld_valid[p] |->
          inside_load(s_xld_entry[p*XA_W+:XA_W], s_xld_count[p*4+:4], run_base, run_count) ||
          (loads_left == 2'd2 &&
          inside_load(s_xld_entry[p*XA_W+:XA_W], s_xld_count[p*4+:4], base_q[1], count_q[1])))
      else $error("mw_xbuf_chk %m: port %0d beat outside the outstanding loads", p);
      a_beat_running :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_xld_valid[p] && s_xld_ready[p] |->
          inside_load(s_xld_entry[p*XA_W+:XA_W], s_xld_count[p*4+:4], run_base, run_count))
      else $error("mw_xbuf_chk %m: port %0d beat of a waiting load accepted", p);

      // Beats held until accepted
      a_beat_hold :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_xld_valid[p] && !s_xld_ready[p] |=> s_xld_valid[p] &&
          $stable(
          s_xld_entry[p*XA_W+:XA_W]
      ) && $stable(
          s_xld_count[p*4+:4]
      ))
      else $error("mw_xbuf_chk %m: port %0d beat dropped while stalled", p);
    end
  endgenerate

endmodule

module mw_xbuf_lane_chk #(
    parameter int QUEUE_DEPTH = 8,
    parameter int ROB_DEPTH = 16,
    parameter int SLOT_W = 4,
    parameter int BANK_W = 4,
    parameter int ROW_W = 10,
    parameter int BANKS = 16,
    parameter int STAGES = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             abort,
    input logic [                      1:0] cand_valid,
    input logic [                      1:0] grant,
    input logic [             2*BANK_W-1:0] cand_bank,
    input logic [              2*ROW_W-1:0] cand_row,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count_reg,
    input logic [  $clog2(ROB_DEPTH+1)-1:0] rob_count_reg,
    input logic [            ROB_DEPTH-1:0] rob_valid_reg,
    input logic [                      1:0] last_valid,
    input logic [             2*SLOT_W-1:0] last_slot,
    input logic [             2*BANK_W-1:0] last_bank,
    input logic [                BANKS-1:0] bank_bad,
    input logic [          QUEUE_DEPTH-1:0] queue_load,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count_next,
    input logic [                      1:0] taken,
    input logic [                      1:0] pipe_valid      [STAGES],
    input logic                             pop,
    input logic                             m_xrsp_valid
);

  // Queue entries, read pipeline stages, reorder buffer writes and the held return
  logic [QUEUE_DEPTH+STAGES+2:0] probe_en;
  logic [QUEUE_DEPTH+STAGES+2:0] probe_valid;

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      probe_en[k]    = queue_load[k];
      probe_valid[k] = k < int'(queue_count_next);
    end
    probe_en[QUEUE_DEPTH] = taken != 2'b00;
    probe_valid[QUEUE_DEPTH] = taken != 2'b00;
    for (int t = 1; t < STAGES; t++) begin
      probe_en[QUEUE_DEPTH+t]    = pipe_valid[t-1] != 2'b00;
      probe_valid[QUEUE_DEPTH+t] = pipe_valid[t-1] != 2'b00;
    end
    probe_en[QUEUE_DEPTH+STAGES+:2] = pipe_valid[STAGES-1];
    probe_valid[QUEUE_DEPTH+STAGES+:2] = pipe_valid[STAGES-1];
    probe_en[QUEUE_DEPTH+STAGES+2] = pop;
    probe_valid[QUEUE_DEPTH+STAGES+2] = m_xrsp_valid;
  end

  mw_en_probe #(
      .KIND ("datapath"),
      .WIDTH(QUEUE_DEPTH + STAGES + 3)
  ) u_en_probe (
      .clk  (clk),
      .en   (probe_en),
      .valid(probe_valid)
  );

  // Queue and reorder buffer within bounds
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count_reg) <= QUEUE_DEPTH && int'(queue_count_reg) <= int'(rob_count_reg))
  else $error("mw_xbuf_lane_chk %m: queue count %0d", queue_count_reg);
  a_rob_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rob_count_reg) <= ROB_DEPTH)
  else $error("mw_xbuf_lane_chk %m: reorder count %0d", rob_count_reg);

  // Grants only to presented requests, two on one bank only for one entry
  a_grant_presented :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~cand_valid) == 0)
  else $error("mw_xbuf_lane_chk %m: grant without a request");
  a_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant == 2'b11 |-> cand_bank[BANK_W-1:0] != cand_bank[2*BANK_W-1:BANK_W] ||
      cand_row[ROW_W-1:0] == cand_row[2*ROW_W-1:ROW_W])
  else $error("mw_xbuf_lane_chk %m: two grants on one bank for two entries");

  // Returned data lands in free slots
  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_cand
      a_slot_free :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          last_valid[c] |-> !rob_valid_reg[last_slot[c*SLOT_W+:SLOT_W]])
      else $error("mw_xbuf_lane_chk %m: reorder slot written twice");

      // An uncorrectable word never becomes a return
      a_bad_held :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          last_valid[c] && bank_bad[last_bank[c*BANK_W+:BANK_W]] |=>
          !rob_valid_reg[$past(
          last_slot[c*SLOT_W+:SLOT_W]
      )])
      else $error("mw_xbuf_lane_chk %m: uncorrectable word returned");
    end
  endgenerate
  a_slots_differ :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      last_valid == 2'b11 |-> last_slot[SLOT_W-1:0] != last_slot[2*SLOT_W-1:SLOT_W])
  else $error("mw_xbuf_lane_chk %m: two returns to one slot");

endmodule

module mw_xbuf_replica_chk #(
    parameter int REQUESTS = 16,
    parameter int BANK_W = 4,
    parameter int ROW_W = 10,
    parameter int BANKS = 16,
    parameter int HALVES = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [             REQUESTS-1:0] cand_valid,
    input logic [      REQUESTS*BANK_W-1:0] cand_bank,
    input logic [       REQUESTS*ROW_W-1:0] cand_row,
    input logic [             REQUESTS-1:0] grant,
    input logic [                BANKS-1:0] bank_grant_any,
    input logic [         HALVES*BANKS-1:0] fifo_push,
    input logic [         HALVES*BANKS-1:0] fifo_ready,
    input logic [   HALVES*BANKS*ROW_W-1:0] load_row,
    input logic [         HALVES*BANKS-1:0] fifo_valid,
    input logic [         HALVES*BANKS-1:0] fifo_pop,
    input logic [                BANKS-1:0] check_load
);

  localparam int PATHS = HALVES * BANKS;

  // Bank command, write word and checked word registers of every bank
  mw_en_probe #(
      .KIND ("datapath"),
      .WIDTH(2 * BANKS + PATHS)
  ) u_en_probe (
      .clk  (clk),
      .en   ({check_load, fifo_pop, bank_grant_any}),
      .valid({check_load, fifo_valid, bank_grant_any})
  );

  // Every write FIFO takes only words of its own half, and only with room
  genvar w;
  generate
    for (w = 0; w < PATHS; w = w + 1) begin : g_path
      a_fifo_room :
      assert property (@(posedge clk) disable iff (!rst_n) fifo_push[w] |-> fifo_ready[w])
      else $error("mw_xbuf_replica_chk %m: write FIFO %0d pushed while full", w);
      if (HALVES > 1) begin : g_half
        a_fifo_half :
        assert property (@(posedge clk) disable iff (!rst_n)
            fifo_push[w] |-> load_row[w*ROW_W+ROW_W-1] == (w >= BANKS))
        else $error("mw_xbuf_replica_chk %m: write FIFO %0d given a row of the other half", w);
      end
    end
  endgenerate

  // Grants on one bank in one cycle share one entry
  genvar r;
  genvar s;
  generate
    for (r = 0; r < REQUESTS; r = r + 1) begin : g_first
      for (s = r + 1; s < REQUESTS; s = s + 1) begin : g_second
        a_one_read :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[r] && grant[s] &&
            cand_bank[r*BANK_W+:BANK_W] == cand_bank[s*BANK_W+:BANK_W] |->
            cand_row[r*ROW_W+:ROW_W] == cand_row[s*ROW_W+:ROW_W])
        else $error("mw_xbuf_replica_chk %m: requests %0d and %0d share a read", r, s);

        // A request for a granted entry is served with it
        a_merged :
        assert property (@(posedge clk) disable iff (!rst_n)
            grant[r] && cand_valid[s] &&
            cand_bank[r*BANK_W+:BANK_W] == cand_bank[s*BANK_W+:BANK_W] &&
            cand_row[r*ROW_W+:ROW_W] == cand_row[s*ROW_W+:ROW_W] |-> grant[s])
        else $error("mw_xbuf_replica_chk %m: request %0d not merged with %0d", s, r);
      end
    end
  endgenerate

endmodule

bind mw_xbuf mw_xbuf_chk #(
    .LANES       (LANES),
    .RD_PORTS    (RD_PORTS),
    .TILE_ENTRIES(TILE_ENTRIES),
    .X_SLICES    (X_SLICES)
) u_mw_xbuf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_xreq_valid   (s_xreq_valid),
    .s_xreq_ready   (s_xreq_ready),
    .s_xreq_addr    (s_xreq_addr),
    .m_xrsp_valid   (m_xrsp_valid),
    .m_xrsp_ready   (m_xrsp_ready),
    .m_xrsp_data    (m_xrsp_data),
    .s_xload_fire   (s_xload_fire),
    .s_xload_count  (s_xload_count),
    .s_xload_base   (s_xload_base),
    .s_xld_valid    (s_xld_valid),
    .s_xld_ready    (s_xld_ready),
    .s_xld_entry    (s_xld_entry),
    .s_xld_count    (s_xld_count),
    .m_xload_done   (m_xload_done),
    .load_active_reg(load_active_reg),
    .wait_valid_reg (wait_valid_reg),
    .s_xext_lo      (s_xext_lo),
    .s_xext_hi      (s_xext_hi),
    .sleep_reg      (sleep_reg),
    .ecc_inject     (ecc_inject),
    .inject_mode_reg(inject_mode_reg),
    .m_inject_done  (m_inject_done),
    .m_ecc_corr     (m_ecc_corr),
    .m_ecc_err_valid(m_ecc_err_valid),
    .m_ecc_err_entry(m_ecc_err_entry),
    .job_prec       (job_prec),
    .abort          (abort),
    .idle           (idle)
);

bind mw_xbuf_lane mw_xbuf_lane_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .ROB_DEPTH  (ROB_DEPTH),
    .SLOT_W     ($clog2(ROB_DEPTH)),
    .BANK_W     (BANK_W),
    .ROW_W      (ROW_W),
    .BANKS      (BANKS),
    .STAGES     (STAGES)
) u_mw_xbuf_lane_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .abort          (abort),
    .cand_valid     (cand_valid),
    .grant          (grant),
    .cand_bank      (cand_bank),
    .cand_row       (cand_row),
    .queue_count_reg(queue_count_reg),
    .rob_count_reg  (rob_count_reg),
    .rob_valid_reg  (rob_valid_reg),
    .last_valid     (pipe_valid_reg[STAGES-1]),
    .last_slot      (pipe_slot_reg[STAGES-1]),
    .last_bank      (pipe_bank_reg[STAGES-1]),
    .bank_bad       (bank_bad),
    .queue_load     (queue_load),
    .queue_count_next(queue_count_next),
    .taken          (taken),
    .pipe_valid     (pipe_valid_reg),
    .pop            (pop),
    .m_xrsp_valid   (m_xrsp_valid)
);

bind mw_xbuf_replica mw_xbuf_replica_chk #(
    .REQUESTS(REQUESTS),
    .BANK_W  (BANK_W),
    .ROW_W   (ROW_W),
    .BANKS   (BANKS),
    .HALVES  (HALVES)
) u_mw_xbuf_replica_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cand_valid    (cand_valid),
    .cand_bank     (cand_bank),
    .cand_row      (cand_row),
    .grant         (grant),
    .bank_grant_any(bank_grant_any),
    .fifo_push     (fifo_push),
    .fifo_ready    (fifo_ready),
    .load_row      (load_row),
    .fifo_valid    (fifo_valid),
    .fifo_pop      (fifo_pop),
    .check_load    (check_load)
);

// Read word and read row registers of every bank
bind mw_xbuf_bank mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2)
) u_mw_xbuf_bank_en_probe (
    .clk  (clk),
    .en   ({read_valid_reg, read_en}),
    .valid({read_valid_reg, read_en})
);

// A slice takes one command a cycle, and only while awake
module mw_xbuf_bank_chk #(
    parameter int SLICE_W = 2,
    parameter int SLICES = 4,
    parameter int HALVES = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      read_en,
    input logic [        HALVES-1:0] write_en,
    input logic [       SLICE_W-1:0] read_slice,
    input logic [HALVES*SLICE_W-1:0] write_slice,
    input logic [        SLICES-1:0] sleep
);

  genvar s;
  genvar h;
  generate
    for (s = 0; s < SLICES; s = s + 1) begin : g_slice
      logic [HALVES:0] command;
      always_comb begin
        command[HALVES] = read_en && int'(read_slice) == s;
        for (int k = 0; k < HALVES; k++) begin
          command[k] = write_en[k] && int'(write_slice[k*SLICE_W+:SLICE_W]) == s;
        end
      end
      a_slice_port :
      assert property (@(posedge clk) disable iff (!rst_n) $countones(command) <= 1)
      else $error("mw_xbuf_bank_chk %m: slice %0d given %b in one cycle", s, command);
      a_write_awake :
      assert property (@(posedge clk) disable iff (!rst_n) command[HALVES-1:0] != 0 |-> !sleep[s])
      else $error("mw_xbuf_bank_chk %m: write to slice %0d while asleep", s);
    end

    // Each write path stays in the slices of its half
    for (h = 0; h < HALVES; h = h + 1) begin : g_half
      a_write_half :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_en[h] |-> int'(write_slice[h*SLICE_W+:SLICE_W]) / (SLICES / HALVES) == h)
      else $error("mw_xbuf_bank_chk %m: write path %0d outside its half", h);
    end
  endgenerate

endmodule

bind mw_xbuf_bank mw_xbuf_bank_chk #(
    .SLICE_W(SLICE_W),
    .SLICES (SLICES),
    .HALVES (HALVES)
) u_mw_xbuf_bank_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .read_en    (read_en),
    .write_en   (write_en),
    .read_slice (read_slice),
    .write_slice(write_slice),
    .sleep      (sleep)
);
