// Row accumulator checker

`include "mw_defs.vh"

module mw_racc_chk #(
    parameter int CONTEXTS   = 12,
    parameter int POOL_DEPTH = 24,
    parameter int ROB_DEPTH  = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_prod_valid,
    input logic                  s_prod_ready,
    input logic [  `MW_FP_W-1:0] s_prod_data,
    input logic [ `MW_ROW_W-1:0] s_prod_row,
    input logic                  s_prod_first,
    input logic                  s_prod_last,
    input logic                  s_prod_tile_end,
    input logic                  m_upd_valid,
    input logic                  m_upd_ready,
    input logic [  `MW_FP_W-1:0] m_upd_data,
    input logic [ `MW_ROW_W-1:0] m_upd_row,
    input logic                  m_upd_tile_end,
    input logic                  job_prec,
    input logic                  abort,
    input logic                  idle,
    input logic [  CONTEXTS-1:0] ctx_alloc,
    input logic [          31:0] ctx_count,
    input logic [POOL_DEPTH-1:0] pool_used,
    input logic [          31:0] pool_count,
    input logic [          31:0] rob_count
);
  logic prod_fire;

  assign prod_fire = s_prod_valid & s_prod_ready;

  // Track whether a segment is open on the input
  logic segment_open;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      segment_open <= 1'b0;
    end else if (prod_fire && !s_prod_tile_end) begin
      segment_open <= !s_prod_last;
    end
  end

  // Remember any output backpressure since the unit was last empty
  logic backpressured;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      backpressured <= 1'b0;
    end else if (m_upd_valid && !m_upd_ready) begin
      backpressured <= 1'b1;
    end else if (idle) begin
      backpressured <= 1'b0;
    end
  end

  // Nothing is accepted in reset
  a_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !s_prod_ready);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_upd_valid);

  // Product handshake
  a_prod_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (s_prod_valid && !s_prod_ready) |=> s_prod_valid);

  a_prod_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (s_prod_valid && !s_prod_ready) |=>
      $stable(
      {s_prod_data, s_prod_row, s_prod_first, s_prod_last, s_prod_tile_end}
  ));

  // Segments open with first and close with last, and tile ends fall between them
  a_segment_first :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (prod_fire && !s_prod_tile_end) |-> (s_prod_first == !segment_open));

  a_tile_end_between :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (prod_fire && s_prod_tile_end) |-> !segment_open);

  // Update handshake
  a_upd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (m_upd_valid && !m_upd_ready) |=> m_upd_valid);

  a_upd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (m_upd_valid && !m_upd_ready) |=> $stable(
      {m_upd_data, m_upd_row, m_upd_tile_end}
  ));

  // Full input rate while the output has never pushed back
  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (s_prod_valid && !backpressured) |-> s_prod_ready);

  // An idle unit offers nothing
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !m_upd_valid);

  // Occupancy counts match their maps and stay within capacity
  a_ctx_count :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_count == $countones(
      ctx_alloc
  )) && (ctx_count <= CONTEXTS));

  a_pool_count :
  assert property (@(posedge clk) disable iff (!rst_n) (pool_count == $countones(
      pool_used
  )) && (pool_count < POOL_DEPTH));

  a_rob_count :
  assert property (@(posedge clk) disable iff (!rst_n) rob_count <= ROB_DEPTH);

  // The precision holds while the unit has work
  a_prec_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort) !idle |=> $stable(job_prec));

endmodule

bind mw_racc mw_racc_chk #(
    .CONTEXTS  (CONTEXTS),
    .POOL_DEPTH(POOL_DEPTH),
    .ROB_DEPTH (ROB_DEPTH)
) u_mw_racc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_prod_valid   (s_prod_valid),
    .s_prod_ready   (s_prod_ready),
    .s_prod_data    (s_prod_data),
    .s_prod_row     (s_prod_row),
    .s_prod_first   (s_prod_first),
    .s_prod_last    (s_prod_last),
    .s_prod_tile_end(s_prod_tile_end),
    .m_upd_valid    (m_upd_valid),
    .m_upd_ready    (m_upd_ready),
    .m_upd_data     (m_upd_data),
    .m_upd_row      (m_upd_row),
    .m_upd_tile_end (m_upd_tile_end),
    .job_prec       (job_prec),
    .abort          (abort),
    .idle           (idle),
    .ctx_alloc      (u_ctx.alloc),
    .ctx_count      (32'(ctx_count)),
    .pool_used      (u_pool.used_reg),
    .pool_count     (32'(pool_count)),
    .rob_count      (32'(rob_count))
);

// Bank enables for the power figures
bind mw_racc mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2)
) u_en_input (
    .clk  (clk),
    .en   ({in_load_product, in_load_token}),
    .valid({accept & ~s_prod_tile_end, accept})
);

bind mw_racc mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2 * `MW_FP_ADD_LAT)
) u_en_tags (
    .clk  (clk),
    .en   ({tree_tag_valid_reg[`MW_FP_ADD_LAT-2:0], tree_issue,
            fold_tag_valid_reg[`MW_FP_ADD_LAT-2:0], fold_issue}),
    .valid({tree_tag_valid_reg[`MW_FP_ADD_LAT-2:0], |u_ctx.grant,
            fold_tag_valid_reg[`MW_FP_ADD_LAT-2:0], in_append & open_wrapped})
);

bind mw_racc mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(3)
) u_en_pool (
    .clk  (clk),
    .en   ({tree_done & ~tree_done_final, fold_done, in_store}),
    .valid({tree_out_valid, fold_out_valid, in_valid_reg & ~in_tile_end_reg})
);

bind mw_racc mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(3)
) u_en_rob (
    .clk  (clk),
    .en   ({retire, in_single, in_single | in_open}),
    .valid({retire, in_single, in_valid_reg & ~in_tile_end_reg & in_first_reg})
);
