// Multiply lane checker

`include "mw_defs.vh"

module mw_lane_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_ljob_valid,
    input logic                      s_ljob_ready,
    input logic [    `MW_LJOB_W-1:0] s_ljob_data,
    input logic                      s_val_valid,
    input logic                      s_val_ready,
    input logic                      s_idx_valid,
    input logic                      s_idx_ready,
    input logic                      m_xreq_valid,
    input logic                      m_xreq_ready,
    input logic [   `MW_XADDR_W-1:0] m_xreq_addr,
    input logic                      s_xrsp_valid,
    input logic                      s_xrsp_ready,
    input logic                      m_prod_valid,
    input logic                      m_prod_ready,
    input logic [      `MW_FP_W-1:0] m_prod_data,
    input logic [     `MW_ROW_W-1:0] m_prod_row,
    input logic                      m_prod_first,
    input logic                      m_prod_last,
    input logic                      m_prod_tile_end,
    input logic                      m_tile_checked,
    input logic                      m_tile_done,
    input logic                      m_err,
    input logic                      abort,
    input logic                      idle,
    input logic                      out_push,
    input logic                      out_ready,
    input logic                      mul_valid,
    input logic [`MW_FP_MUL_LAT-1:0] delay_valid_reg,
    input logic [`MW_FP_MUL_LAT-1:0] delay_end_reg,
    input logic [    `MW_LCYC_W-1:0] m_cycle_class,
    input logic                      issue_nonzero,
    input logic                      tag_valid,
    input logic                      head_end,
    input logic                      room,
    input logic                      take_nonzero,
    input logic                      take_end,
    input logic                      pick_fault
);

  localparam LAST = `MW_FP_MUL_LAT - 1;

  logic error_seen;
  logic xreq_held;
  logic [`MW_XADDR_W-1:0] xreq_before;
  logic prod_held;
  logic [`MW_FP_W+`MW_ROW_W+2:0] prod_before;
  wire [`MW_FP_W+`MW_ROW_W+2:0] prod = {
    m_prod_tile_end, m_prod_last, m_prod_first, m_prod_row, m_prod_data
  };

  // Track offers that were not taken, and a column fault until abort
  always_ff @(posedge clk) begin
    xreq_held   <= rst_n && !abort && m_xreq_valid && !m_xreq_ready;
    xreq_before <= m_xreq_addr;
    prod_held   <= rst_n && !abort && m_prod_valid && !m_prod_ready;
    prod_before <= prod;
    if (!rst_n || abort) error_seen <= 1'b0;
    else if (m_err) error_seen <= 1'b1;
  end

  // Nothing is taken in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_ljob_ready && !s_val_ready && !s_idx_ready && !s_xrsp_ready);

  a_xreq_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      xreq_held |-> m_xreq_valid && (m_xreq_addr == xreq_before));

  a_prod_stable :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      prod_held |-> m_prod_valid && (prod == prod_before));

  // Values and indices are taken in pairs
  a_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_val_ready == s_idx_ready) && (!s_val_ready || (s_val_valid && s_idx_valid)));

  a_job_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_ljob_valid && !s_ljob_data[`MW_LJOB_TILE_END] |-> (s_ljob_data[`MW_LJOB_LEN] != '0));

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_err |=> !m_err);

  // Carry the tile number with each nonzero as a reference for the tile counts
  // The counts restart at an abort, which empties the pick stage.
  logic [31:0] ends_taken;
  logic [31:0] pick_tile;
  logic [31:0] fault_tile;
  logic [31:0] ends_checked;
  logic [31:0] ends_done;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      ends_taken   <= 32'd0;
      ends_checked <= 32'd0;
      ends_done    <= 32'd0;
    end else begin
      if (take_end) ends_taken <= ends_taken + 1'b1;
      if (m_tile_checked) ends_checked <= ends_checked + 1'b1;
      if (m_tile_done) ends_done <= ends_done + 1'b1;
    end
    if (take_nonzero) pick_tile <= ends_taken;
    if (pick_fault) fault_tile <= pick_tile;
  end

  // A column fault follows the check pulses of exactly the tile ends before it
  a_fault_tile :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      m_err |-> !m_tile_checked && (ends_checked == fault_tile));

  a_done_after_check :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (ends_done + 32'(m_tile_done)) <= ends_checked);

  a_check_after_take :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      (ends_checked + 32'(m_tile_checked)) <= ends_taken);

  a_err_stops :
  assert property (@(posedge clk) disable iff (!rst_n) error_seen |-> !m_xreq_valid);

  // Multiplier results line up with their tags
  a_mul_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      mul_valid == (delay_valid_reg[LAST] && !delay_end_reg[LAST]));

  // An abort flushes the product queue and drops the multiplier's results
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n || abort) out_push |-> out_ready);

  // Put every cycle in exactly one class, judged at the issue point
  wire nonzero_waits = tag_valid && !head_end;
  wire class_nnz = issue_nonzero;
  wire class_y = nonzero_waits && !room;
  wire class_x = nonzero_waits && room && !s_xrsp_valid;
  wire class_stream = !nonzero_waits;
  logic [`MW_LCYC_W-1:0] class_expected;
  logic class_checked;

  always_ff @(posedge clk) begin
    class_checked <= rst_n && !abort;
    class_expected <= class_nnz ? `MW_LCYC_NNZ : class_y ? `MW_LCYC_Y :
        class_x ? `MW_LCYC_X : `MW_LCYC_STREAM;
  end

  a_class_one :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      $onehot({class_nnz, class_y, class_x, class_stream}));

  a_class_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      class_checked |-> (m_cycle_class == class_expected));

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !m_prod_valid && !m_xreq_valid);

endmodule

bind mw_lane mw_lane_chk u_mw_lane_chk (.*);

// Bank enables for the power figures
// The value and index of the pick and request stages, and the value field of a tag, carry
// an operand only for a nonzero, so they are counted apart from the token fields.
bind mw_lane mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2)
) u_en_pick (
    .clk  (clk),
    .en   ({take_nonzero, take_nonzero || take_end}),
    .valid({take_nonzero, take_nonzero || take_end})
);

bind mw_lane mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2)
) u_en_request (
    .clk  (clk),
    .en   ({pick_request && req_free && !pick_end_reg, pick_request && req_free}),
    .valid({pick_request && !pick_end_reg, pick_request})
);

bind mw_lane mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2)
) u_en_tag (
    .clk  (clk),
    .en   ({req_done, req_done}),
    .valid({req_done && !req_end_reg, req_done})
);

bind mw_lane mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(`MW_FP_MUL_LAT)
) u_en_delay (
    .clk  (clk),
    .en   ({delay_valid_reg[`MW_FP_MUL_LAT-2:0], issue}),
    .valid({delay_valid_reg[`MW_FP_MUL_LAT-2:0] & delay_keep_reg[`MW_FP_MUL_LAT-2:0], issue})
);
