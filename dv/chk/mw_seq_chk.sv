// Mweru-SpMV job sequencer checker

`include "mw_defs.vh"

module mw_seq_chk #(
    parameter int LANES        = 16,
    parameter int TILE_ENTRIES = 16384
) (
    input logic                clk,
    input logic                rst_n,
    input logic                abort,
    input logic [         2:0] state_reg,
    input logic                s_job_ready,
    input logic                m_end_valid,
    input logic                m_end_ready,
    input logic [         7:0] m_end_status,
    input logic [         7:0] m_end_unit,
    input logic [        63:0] m_end_detail,
    input logic [        63:0] m_end_nnz,
    input logic                m_tbl_req_valid,
    input logic                m_tbl_req_ready,
    input logic [        47:0] m_tbl_req_addr,
    input logic [         3:0] m_tbl_req_beats,
    input logic                s_tbl_rsp_ready,
    input logic                m_lane_valid,
    input logic                m_lane_ready,
    input logic [         3:0] m_lane_index,
    input logic [        47:0] m_lane_val_addr,
    input logic                m_credit_valid,
    input logic                m_credit_ready,
    input logic [LANES*32-1:0] m_credit_nnz,
    input logic                m_credit_last,
    input logic                m_xload_valid,
    input logic                m_xload_ready,
    input logic [        47:0] m_xload_addr,
    input logic [        14:0] m_xload_count,
    input logic [        14:0] m_xload_base,
    input logic                s_xload_done,
    input logic [        14:0] m_xext_lo,
    input logic [        14:0] m_xext_hi,
    input logic                m_dtile_valid,
    input logic                m_dtile_ready,
    input logic [LANES*32-1:0] m_dtile_nnz,
    input logic [        14:0] m_dtile_rows,
    input logic [        14:0] m_dtile_width,
    input logic [        14:0] m_dtile_xbase,
    input logic                m_ytile_valid,
    input logic                m_ytile_ready,
    input logic [        14:0] m_ytile_rows,
    input logic [        47:0] m_ytile_addr,
    input logic                m_ytile_last_job,
    input logic                s_ytile_issued,
    input logic [   LANES-1:0] s_lane_tile_checked,
    input logic [   LANES-1:0] s_lane_tile_done,
    input logic [   LANES-1:0] s_lane_err,
    input logic [LANES*32-1:0] lane_check_count_reg,
    input logic                start,
    input logic [        31:0] job_n,
    input logic [        31:0] job_w,
    input logic                lanes_done,
    input logic [         3:0] y_pend_reg,
    input logic                y_last_sent_reg,
    input logic                tile_push,
    input logic                tile_push_ready,
    input logic                credit_push,
    input logic                credit_push_ready,
    input logic                all_idle
);

  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_ABORT = 3'd2;
  localparam logic [2:0] S_END = 3'd3;
  localparam logic [2:0] S_FATAL = 3'd4;
  localparam int HALF = TILE_ENTRIES / 2;

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic [14:0] half_base(input logic half);
    return half ? 15'(HALF) : 15'd0;
  endfunction

  // Model the x buffer halves
  // Each half remembers one past the last decoder tile that reads it, and
  // a load into it is legal once every lane has counted that many tiles.
  wire         xload_fire = m_xload_valid && m_xload_ready;
  wire         dtile_fire = m_dtile_valid && m_dtile_ready;
  wire         load_half = (m_xload_base == 15'(HALF));
  wire         dtile_half = (m_dtile_xbase == 15'(HALF));

  logic        halves_q;
  logic [ 1:0] loads_q;
  logic [ 1:0] load_halves_q;
  logic        next_load_half_q;
  logic        next_dtile_half_q;
  logic [ 1:0] filled_q;
  logic [31:0] dtiles_q;
  logic [31:0] reader_end_q                                [    2];
  logic [31:0] lane_tiles_q                                [LANES];
  logic [31:0] lane_checks_q                               [LANES];
  logic [31:0] fault_tile_q                                [LANES];
  logic [ 1:0] half_read;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      half_read[half] = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_tiles_q[lane] < reader_end_q[half]) half_read[half] = 1'b0;
      end
    end
  end

  // Keep the outstanding loads as an ordered queue of their halves
  // Without halves one load is outstanding at a time. With halves a second
  // one may follow into the other half, and done pulses come back in order.
  logic [1:0] loads_left;
  logic       head_half;

  always_comb begin
    loads_left = loads_q - 2'(s_xload_done && loads_q != 2'd0);
    head_half  = s_xload_done ? load_halves_q[1] : load_halves_q[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      halves_q          <= rst_n && (job_n > job_w) && (job_w <= 32'(HALF));
      loads_q           <= 2'd0;
      load_halves_q     <= 2'b00;
      next_load_half_q  <= 1'b0;
      next_dtile_half_q <= 1'b0;
      filled_q          <= 2'b00;
      dtiles_q          <= 32'd0;
      reader_end_q[0]   <= 32'd0;
      reader_end_q[1]   <= 32'd0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_tiles_q[lane]  <= 32'd0;
        lane_checks_q[lane] <= 32'd0;
        fault_tile_q[lane]  <= 32'd0;
      end
    end else begin
      loads_q <= loads_left + 2'(xload_fire);
      if (s_xload_done) begin
        load_halves_q[0]         <= load_halves_q[1];
        filled_q[load_halves_q[0]] <= 1'b1;
      end
      if (xload_fire) begin
        load_halves_q[loads_left[0]] <= load_half;
        filled_q[load_half]          <= 1'b0;
        next_load_half_q             <= halves_q && !next_load_half_q;
      end
      if (dtile_fire) begin
        dtiles_q                 <= dtiles_q + 1'b1;
        reader_end_q[dtile_half] <= dtiles_q + 1'b1;
        next_dtile_half_q        <= halves_q && !next_dtile_half_q;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (s_lane_tile_done[lane]) lane_tiles_q[lane] <= lane_tiles_q[lane] + 1'b1;
        if (s_lane_tile_checked[lane]) lane_checks_q[lane] <= lane_checks_q[lane] + 1'b1;
        if (s_lane_err[lane]) fault_tile_q[lane] <= lane_checks_q[lane];
      end
    end
  end

  // Check that nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (!rst_n |-> !s_job_ready && !m_end_valid && !m_tbl_req_valid &&
      !s_tbl_rsp_ready && !m_lane_valid && !m_credit_valid && !m_xload_valid && !m_dtile_valid &&
      !m_ytile_valid)
  else $error("mw_seq_chk %m: port active in reset");

  default disable iff (!rst_n);

  // Check handshakes outside an abort
  a_tbl_stable :
  assert property (m_tbl_req_valid && !m_tbl_req_ready && !abort |=> abort ||
      (m_tbl_req_valid && $stable(
      m_tbl_req_addr
  ) && $stable(
      m_tbl_req_beats
  )))
  else $error("mw_seq_chk %m: table request changed before ready");
  a_lane_stable :
  assert property (m_lane_valid && !m_lane_ready && !abort |=> abort || (m_lane_valid && $stable(
      m_lane_index
  ) && $stable(
      m_lane_val_addr
  )))
  else $error("mw_seq_chk %m: lane bases changed before ready");
  a_credit_stable :
  assert property (m_credit_valid && !m_credit_ready && !abort |=> abort ||
      (m_credit_valid && $stable(
      m_credit_nnz
  ) && $stable(
      m_credit_last
  )))
  else $error("mw_seq_chk %m: credit changed before ready");
  a_xload_stable :
  assert property (m_xload_valid && !m_xload_ready && !abort |=> abort || (m_xload_valid && $stable(
      m_xload_addr
  ) && $stable(
      m_xload_count
  )))
  else $error("mw_seq_chk %m: x load changed before ready");
  a_dtile_stable :
  assert property (m_dtile_valid && !m_dtile_ready && !abort |=> abort || (m_dtile_valid && $stable(
      m_dtile_nnz
  ) && $stable(
      m_dtile_rows
  ) && $stable(
      m_dtile_width
  )))
  else $error("mw_seq_chk %m: decoder tile changed before ready");
  a_ytile_stable :
  assert property (m_ytile_valid && !m_ytile_ready && !abort |=> abort || (m_ytile_valid && $stable(
      m_ytile_rows
  ) && $stable(
      m_ytile_addr
  ) && $stable(
      m_ytile_last_job
  )))
  else $error("mw_seq_chk %m: row tile changed before ready");
  a_end_stable :
  assert property (m_end_valid && !m_end_ready |=> m_end_valid && $stable(
      m_end_status
  ) && $stable(
      m_end_nnz
  ))
  else $error("mw_seq_chk %m: job end changed before ready");

  // Check the abort
  a_abort_state :
  assert property (abort == (state_reg == S_ABORT || state_reg == S_FATAL))
  else $error("mw_seq_chk %m: abort %0b in state %0d", abort, state_reg);
  a_abort_silent :
  assert property (abort |-> !m_tbl_req_valid && !m_lane_valid && !m_credit_valid &&
      !m_xload_valid && !m_dtile_valid && !m_ytile_valid)
  else $error("mw_seq_chk %m: request offered during abort");
  a_drain_before_end :
  assert property ($past(state_reg) == S_ABORT && state_reg == S_END |-> $past(all_idle))
  else $error("mw_seq_chk %m: job ended before every unit was idle");

  // Check table bursts
  a_tbl_burst :
  assert property (m_tbl_req_valid |-> m_tbl_req_beats >= 4'd1 && m_tbl_req_beats <= 4'd8 &&
      ({1'b0, m_tbl_req_addr[7:5]} + m_tbl_req_beats <= 5'd8) && m_tbl_req_addr[4:0] == 5'd0)
  else $error("mw_seq_chk %m: table burst of %0d beats at %h", m_tbl_req_beats, m_tbl_req_addr);
  a_tile_room :
  assert property (tile_push |-> tile_push_ready)
  else $error("mw_seq_chk %m: tile entry arrived without reserved room");
  a_credit_room :
  assert property (credit_push |-> credit_push_ready)
  else $error("mw_seq_chk %m: credit entry arrived without reserved room");

  // Check ordering of the walk
  a_credit_after_lanes :
  assert property (m_credit_valid |-> lanes_done)
  else $error("mw_seq_chk %m: credit before every lane was programmed");
  a_xload_after_lanes :
  assert property (m_xload_valid |-> lanes_done)
  else $error("mw_seq_chk %m: x load offered before the lane table passed its check");
  a_xload_queue :
  assert property (m_xload_valid |-> loads_left == 2'd0 || (halves_q && loads_left == 2'd1))
  else $error("mw_seq_chk %m: x load offered with %0d outstanding", loads_left);
  a_xload_other_half :
  assert property (m_xload_valid && loads_left == 2'd1 |-> load_half != head_half)
  else $error("mw_seq_chk %m: second x load into the half of the running one");
  a_xload_done_expected :
  assert property (s_xload_done |-> loads_q != 2'd0)
  else $error("mw_seq_chk %m: x load done with none outstanding");
  a_xload_half_free :
  assert property (xload_fire |-> half_read[load_half])
  else $error("mw_seq_chk %m: x load into half %0d while lanes still read it", load_half);
  a_xload_alternate :
  assert property (xload_fire |-> m_xload_base == half_base(next_load_half_q))
  else
    $error(
        "mw_seq_chk %m: x load base %0d, expected %0d", m_xload_base, half_base(next_load_half_q)
    );
  a_dtile_after_load :
  assert property (m_dtile_valid |-> filled_q[dtile_half])
  else $error("mw_seq_chk %m: decoder tile before its x load finished");
  a_dtile_alternate :
  assert property (dtile_fire |-> m_dtile_xbase == half_base(next_dtile_half_q))
  else
    $error(
        "mw_seq_chk %m: decoder tile base %0d, expected %0d",
        m_dtile_xbase,
        half_base(
            next_dtile_half_q
        )
    );
  a_xext_covers :
  assert property (m_dtile_valid && !abort |-> m_dtile_width <= (dtile_half ? m_xext_hi : m_xext_lo))
  else
    $error("mw_seq_chk %m: extent of half %0d below the tile width %0d", dtile_half, m_dtile_width);
  a_xext_single :
  assert property (!halves_q |-> m_xext_hi == 15'd0)
  else $error("mw_seq_chk %m: upper extent set without halves");
  a_ytile_pending :
  assert property (!(y_pend_reg == 4'hF && m_ytile_valid && m_ytile_ready))
  else $error("mw_seq_chk %m: row tile count overflow");
  a_issued_expected :
  assert property (s_ytile_issued |-> y_pend_reg != 4'd0 || abort)
  else $error("mw_seq_chk %m: row tile issued that was not sent");
  a_ok_end_complete :
  assert property (m_end_valid && m_end_status == `MW_ST_OK |->
      y_last_sent_reg && y_pend_reg == 4'd0)
  else $error("mw_seq_chk %m: OK end before the last row tile was issued");
  a_ecc_detail :
  assert property (m_end_valid && m_end_status == `MW_ST_ECC_ERROR |-> m_end_unit == 8'd0 &&
      m_end_detail[63:`MW_ECC_DETAIL_Y+1] == '0 && m_end_detail[`MW_ECC_DETAIL_Y-1:15] == '0)
  else $error("mw_seq_chk %m: ECC error detail %h", m_end_detail);

  // Check the tile of a column fault
  // A lane checks a tile end after the decoder has its tile and issues it
  // after the check, and a fault lies in a tile the decoder already has.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_tiles
    a_tile_order :
    assert property (lane_tiles_q[lane] <= lane_checks_q[lane] && lane_checks_q[lane] <= dtiles_q)
    else
      $error(
          "mw_seq_chk %m: lane %0d issued %0d, checked %0d of %0d tiles",
          lane,
          lane_tiles_q[lane],
          lane_checks_q[lane],
          dtiles_q
      );
    a_fault_count :
    assert property (s_lane_err[lane] |->
        lane_check_count_reg[lane*32+:32] == lane_checks_q[lane] && lane_checks_q[lane] < dtiles_q)
    else $error("mw_seq_chk %m: lane %0d faulted in tile %0d of %0d", lane,
                lane_check_count_reg[lane*32+:32], dtiles_q);
  end

  a_column_detail :
  assert property (m_end_valid && m_end_status == `MW_ST_COLUMN_RANGE |->
      m_end_unit < 8'(LANES) && m_end_detail == 64'(fault_tile_q[m_end_unit[3:0]]))
  else $error("mw_seq_chk %m: column range detail %0d for lane %0d", m_end_detail, m_end_unit);

  a_ready_only_idle :
  assert property (s_job_ready |-> state_reg == S_IDLE)
  else $error("mw_seq_chk %m: job taken while busy");

  c_abort_end :
  cover property ($past(state_reg) == S_ABORT && state_reg == S_END);
  c_xload :
  cover property (m_xload_valid && m_xload_ready);
  c_xload_overlap :
  cover property (xload_fire && load_half && !half_read[1'b0]);
  c_xload_second :
  cover property (xload_fire && loads_left == 2'd1);

endmodule

bind mw_seq mw_seq_chk #(
    .LANES       (LANES),
    .TILE_ENTRIES(TILE_ENTRIES)
) u_mw_seq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (abort),
    .state_reg       (state_reg),
    .s_job_ready     (s_job_ready),
    .m_end_valid     (m_end_valid),
    .m_end_ready     (m_end_ready),
    .m_end_status    (m_end_status),
    .m_end_unit      (m_end_unit),
    .m_end_detail    (m_end_detail),
    .m_end_nnz       (m_end_nnz),
    .m_tbl_req_valid (m_tbl_req_valid),
    .m_tbl_req_ready (m_tbl_req_ready),
    .m_tbl_req_addr  (m_tbl_req_addr),
    .m_tbl_req_beats (m_tbl_req_beats),
    .s_tbl_rsp_ready (s_tbl_rsp_ready),
    .m_lane_valid    (m_lane_valid),
    .m_lane_ready    (m_lane_ready),
    .m_lane_index    (m_lane_index),
    .m_lane_val_addr (m_lane_val_addr),
    .m_credit_valid  (m_credit_valid),
    .m_credit_ready  (m_credit_ready),
    .m_credit_nnz    (m_credit_nnz),
    .m_credit_last   (m_credit_last),
    .m_xload_valid   (m_xload_valid),
    .m_xload_ready   (m_xload_ready),
    .m_xload_addr    (m_xload_addr),
    .m_xload_count   (m_xload_count),
    .m_xload_base    (m_xload_base),
    .s_xload_done    (s_xload_done),
    .m_xext_lo       (m_xext_lo),
    .m_xext_hi       (m_xext_hi),
    .m_dtile_valid   (m_dtile_valid),
    .m_dtile_ready   (m_dtile_ready),
    .m_dtile_nnz     (m_dtile_nnz),
    .m_dtile_rows    (m_dtile_rows),
    .m_dtile_width   (m_dtile_width),
    .m_dtile_xbase   (m_dtile_xbase),
    .m_ytile_valid   (m_ytile_valid),
    .m_ytile_ready   (m_ytile_ready),
    .m_ytile_rows    (m_ytile_rows),
    .m_ytile_addr    (m_ytile_addr),
    .m_ytile_last_job(m_ytile_last_job),
    .s_ytile_issued  (s_ytile_issued),
    .s_lane_tile_checked(s_lane_tile_checked),
    .s_lane_tile_done(s_lane_tile_done),
    .s_lane_err      (s_lane_err),
    .lane_check_count_reg(lane_check_count_reg),
    .start           (start_reg),
    .job_n           (n_reg),
    .job_w           (w_reg),
    .lanes_done      (u_tbl.lanes_done),
    .y_pend_reg      (u_walk.y_pend_reg),
    .y_last_sent_reg (u_walk.y_last_sent_reg),
    .tile_push       (u_tbl.u_walk_tiles.entry_complete),
    .tile_push_ready (u_tbl.u_store.room[1]),
    .credit_push     (u_tbl.u_credit_tiles.entry_complete),
    .credit_push_ready(u_tbl.u_store.room[0]),
    .all_idle        (all_idle)
);

// Tile entry store
module mw_seq_store_chk #(
    parameter int TILE_W  = 1024,
    parameter int USE_RAM = 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic [         1:0] s_valid,
    input logic [         1:0] s_complete,
    input logic [         1:0] m_valid,
    input logic [         1:0] m_pop,
    input logic [2*TILE_W-1:0] m_data,
    input logic [         1:0] m_last,
    input logic [         1:0] room
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  a_one_writer :
  assert property (s_valid != 2'b11)
  else $error("mw_seq_store_chk %m: both readers wrote a beat in one cycle");

  for (genvar reader = 0; reader < 2; reader++) begin : g_reader
    a_room :
    assert property (s_valid[reader] && s_complete[reader] |-> room[reader])
    else $error("mw_seq_store_chk %m: entry of reader %0d completed without room", reader);

    a_pop_valid :
    assert property (m_pop[reader] |-> m_valid[reader])
    else $error("mw_seq_store_chk %m: reader %0d popped without an entry", reader);

    a_hold :
    assert property (m_valid[reader] && !m_pop[reader] |=> m_valid[reader] &&
        $stable(m_data[reader*TILE_W+:TILE_W]) && $stable(m_last[reader]))
    else $error("mw_seq_store_chk %m: entry of reader %0d changed before it was taken", reader);
  end

  // A reader refused the shared read port gets it in the next cycle
  // The RAM branch exists only where the store is large enough, so its port
  // signals are reached through the store's own scope.
  if (USE_RAM != 0) begin : g_ram_turn
    wire [1:0] want = mw_seq_store.g_ram.want;
    wire [1:0] grant = mw_seq_store.g_ram.grant;

    for (genvar reader = 0; reader < 2; reader++) begin : g_reader
      a_turn :
      assert property (want[reader] && !grant[reader] |=> grant[reader])
      else $error("mw_seq_store_chk %m: reader %0d refused the read port twice in a row", reader);
    end
  end

endmodule

bind mw_seq_store mw_seq_store_chk #(
    .TILE_W (LANES * 64),
    .USE_RAM(USE_RAM)
) u_mw_seq_store_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .s_valid   (s_valid),
    .s_complete(s_complete),
    .m_valid   (m_valid),
    .m_pop     (m_pop),
    .m_data    (m_data),
    .m_last    (m_last),
    .room      (room)
);
