// Structure decoder checker

`include "mw_defs.vh"

module mw_decode_chk #(
    parameter LANES = 16,
    parameter TILE_ENTRIES = 16384
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_dtile_valid,
    input logic                           s_dtile_ready,
    input logic [LANES*`MW_STR_WIN_W-1:0] s_str_count,
    input logic [LANES*`MW_STR_W*`MW_STR_WIN-1:0] s_str_data,
    input logic [LANES*`MW_STR_WIN_W-1:0] m_str_pop,
    input logic [              LANES-1:0] m_ljob_valid,
    input logic [              LANES-1:0] m_ljob_ready,
    input logic [   LANES*`MW_LJOB_W-1:0] m_ljob_data,
    input logic                           m_rmark_valid,
    input logic                           m_rmark_ready,
    input logic [          `MW_ROW_W-1:0] m_rmark_upto,
    input logic [              LANES-1:0] m_rmark_set,
    input logic [    LANES*`MW_ROW_W-1:0] m_rmark_row,
    input logic                           m_rmark_final,
    input logic                           m_order_valid,
    input logic                           m_order_ready,
    input logic [              LANES-1:0] m_order_mask,
    input logic [              LANES-1:0] m_order_start,
    input logic [    LANES*`MW_ROW_W-1:0] m_order_row,
    input logic [              LANES-1:0] m_order_phase,
    input logic                           m_order_tile_end,
    input logic                           m_err_valid,
    input logic                           abort,
    input logic                           idle,
    input logic                           tile_active_reg,
    input logic                           front_run,
    input logic                           pair,
    input logic                           step_done,
    input logic                           step_open_reg,
    input logic [              LANES-1:0] serve,
    input logic [              LANES-1:0] serve_late,
    input logic [              LANES-1:0] late,
    input logic [              LANES-1:0] done,
    input logic [              LANES-1:0] found,
    input logic [              LANES-1:0] leave,
    input logic [  LANES*`MW_LEN_W-1:0] load_len,
    input logic [              LANES-1:0] ready_reg,
    input logic [              LANES-1:0] one_reg
);

  localparam WIN_W = `MW_STR_WIN_W;
  localparam JOB_W = `MW_LJOB_W;
  localparam ROW_W = `MW_ROW_W;
  localparam LEN_W = `MW_LEN_W;

  // Check an order entry read in global order, phase 0 lanes rising then phase 1 lanes
  // rising. A start opens a later row and a continuation joins the row before it.
  function automatic logic order_in_sequence(input logic [LANES-1:0] mask,
                                             input logic [LANES-1:0] start,
                                             input logic [LANES-1:0] phase,
                                             input logic [LANES*ROW_W-1:0] rows);
    logic             seen;
    logic [ROW_W-1:0] last;
    logic [ROW_W-1:0] row;
    logic             ok;
    seen = 1'b0;
    last = '0;
    ok   = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (mask[lane] && (phase[lane] == pass[0])) begin
          row = rows[lane*ROW_W+:ROW_W];
          if (seen && start[lane] && (row <= last)) ok = 1'b0;
          if (seen && !start[lane] && (row != last)) ok = 1'b0;
          seen = 1'b1;
          last = row;
        end
      end
    end
    return ok;
  endfunction

  logic error_seen;

  // Track a reported error until abort
  always_ff @(posedge clk) begin
    if (!rst_n || abort) error_seen <= 1'b0;
    else if (m_err_valid) error_seen <= 1'b1;
  end

  // Nothing is taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_dtile_ready && (m_str_pop == '0));

  // Nothing is dealt after an error
  a_error_stops :
  assert property (@(posedge clk) disable iff (!rst_n) error_seen |-> (m_str_pop == '0));

  a_error_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_err_valid |=> !m_err_valid);

  a_abort_pops :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> (m_str_pop == '0));

  a_tile_once :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_dtile_valid && s_dtile_ready |-> !tile_active_reg);

  // Idle holds nothing
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (m_ljob_valid == '0) && !m_rmark_valid && !m_order_valid && !tile_active_reg);

  // Row marks and combiner order hold while not taken
  logic mark_held;
  logic [ROW_W+LANES+LANES*ROW_W:0] mark_before;
  logic order_held;
  logic [3*LANES+LANES*ROW_W:0] order_before;
  wire [ROW_W+LANES+LANES*ROW_W:0] mark = {m_rmark_final, m_rmark_row, m_rmark_set, m_rmark_upto};
  wire [3*LANES+LANES*ROW_W:0] order = {
    m_order_tile_end, m_order_phase, m_order_row, m_order_start, m_order_mask
  };

  always_ff @(posedge clk) begin
    mark_held    <= rst_n && !abort && m_rmark_valid && !m_rmark_ready;
    mark_before  <= mark;
    order_held   <= rst_n && !abort && m_order_valid && !m_order_ready;
    order_before <= order;
  end

  a_rmark_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      mark_held |-> m_rmark_valid && (mark == mark_before));

  a_order_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      order_held |-> m_order_valid && (order == order_before));

  // Every order entry starts a segment or ends a tile, never both
  a_order_tile_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_order_valid && m_order_tile_end |-> (m_order_mask == '0));

  a_order_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_order_valid && !m_order_tile_end |-> (m_order_mask != '0));

  a_order_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_order_valid |-> ((m_order_start & ~m_order_mask) == '0));

  a_order_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_order_valid |-> ((m_order_phase & ~m_order_mask) == '0));

  a_order_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_order_valid |-> order_in_sequence(m_order_mask, m_order_start, m_order_phase, m_order_row));

  // A paired cycle deals two whole steps and serves each lane once
  a_pair_complete :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      pair |-> step_done && !step_open_reg &&
      ((serve_late & ~found & ~leave) == '0));

  a_pair_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (late != '0) |-> pair && ((late & ~serve_late) == '0) && ((late & serve) == '0));

  a_rmark_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rmark_valid && m_rmark_final |-> (m_rmark_set == '0));

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      logic [JOB_W-1:0] job;
      logic             job_held;
      logic [JOB_W-1:0] job_before;

      assign job = m_ljob_data[lane*JOB_W+:JOB_W];

      // Remember an offered job that was not taken
      always_ff @(posedge clk) begin
        job_held   <= rst_n && !abort && m_ljob_valid[lane] && !m_ljob_ready[lane];
        job_before <= job;
      end

      // A lane served in phase 0 of a paired cycle is not due again in that cycle
      a_pair_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          front_run && pair && serve[lane] && done[lane] && found[lane] |->
          (load_len[lane*LEN_W+:LEN_W] > LEN_W'(1)));

      // A lane marked ready finds its entry or leaves, and its LENGTH 1 flag is exact
      a_ready_found :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          (serve[lane] || serve_late[lane]) && ready_reg[lane] |->
          (found[lane] || leave[lane]) &&
          (!found[lane] || (one_reg[lane] == (load_len[lane*LEN_W+:LEN_W] == LEN_W'(1)))));

      // The structure window keeps every entry it has shown until it is popped
      logic [WIN_W-1:0] kept;
      logic [`MW_STR_W*`MW_STR_WIN-1:0] kept_data;

      always_ff @(posedge clk) begin
        kept <= s_str_count[lane*WIN_W+:WIN_W] - m_str_pop[lane*WIN_W+:WIN_W];
        kept_data <= s_str_data[lane*`MW_STR_W*`MW_STR_WIN+:`MW_STR_W*`MW_STR_WIN] >>
            (`MW_STR_W * m_str_pop[lane*WIN_W+:WIN_W]);
      end

      a_window_kept :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          !$past(abort) && $past(rst_n) |->
          (s_str_count[lane*WIN_W+:WIN_W] >= kept));

      for (genvar entry = 0; entry < `MW_STR_WIN; entry++) begin : g_entry
        a_entry_kept :
        assert property (@(posedge clk) disable iff (!rst_n || abort)
            !$past(abort) && $past(rst_n) && (kept > WIN_W'(entry)) |->
            (s_str_data[(lane*`MW_STR_WIN+entry)*`MW_STR_W+:`MW_STR_W] ==
             kept_data[entry*`MW_STR_W+:`MW_STR_W]));
      end

      a_pop_visible :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_str_pop[lane*WIN_W+:WIN_W] <= s_str_count[lane*WIN_W+:WIN_W]);

      a_job_stable :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          job_held |-> m_ljob_valid[lane] && (job == job_before));

      a_job_length :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_ljob_valid[lane] && !job[`MW_LJOB_TILE_END] |-> (job[`MW_LJOB_LEN] != '0));

      a_job_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_ljob_valid[lane] && !job[`MW_LJOB_TILE_END] |-> (32'(job[`MW_LJOB_ROW]) < TILE_ENTRIES));

      a_order_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_order_valid && m_order_mask[lane] |->
          (32'(m_order_row[lane*ROW_W+:ROW_W]) < TILE_ENTRIES));

      a_mark_row :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_rmark_valid && m_rmark_set[lane] |->
          (m_rmark_row[lane*ROW_W+:ROW_W] < m_rmark_upto));
    end
  endgenerate

endmodule

bind mw_decode mw_decode_chk #(
    .LANES(LANES),
    .TILE_ENTRIES(TILE_ENTRIES)
) u_mw_decode_chk (.*);
