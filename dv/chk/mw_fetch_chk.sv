// Mweru-SpMV stream fetch checkers

// Top-level handshakes
module mw_fetch_chk #(
    parameter int LANES    = 16,
    parameter int RD_PORTS = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort,
    input logic                   idle,
    input logic [   RD_PORTS-1:0] arvalid,
    input logic [      LANES-1:0] val_valid,
    input logic [      LANES-1:0] val_ready,
    input logic [   LANES*64-1:0] val_data,
    input logic [      LANES-1:0] idx_valid,
    input logic [      LANES-1:0] idx_ready,
    input logic [   LANES*16-1:0] idx_data,
    input logic [    LANES*3-1:0] str_count,
    input logic [    LANES*3-1:0] str_pop,
    input logic [   RD_PORTS-1:0] xld_valid,
    input logic [   RD_PORTS-1:0] xld_ready,
    input logic [RD_PORTS*15-1:0] xld_entry,
    input logic                   yold_valid,
    input logic                   yold_ready,
    input logic [          255:0] yold_data,
    input logic                   dsc_valid,
    input logic                   dsc_ready,
    input logic [          255:0] dsc_data,
    input logic                   tbl_valid,
    input logic                   tbl_ready,
    input logic [          255:0] tbl_data,
    input logic                   err_valid,
    input logic [   RD_PORTS-1:0] stream_hold,
    input logic [RD_PORTS*10-1:0] req_ready
);

  // Lane outputs hold until taken
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    val_hold :
    assert property (@(posedge clk) disable iff (!rst_n || abort)
      val_valid[l] && !val_ready[l] |=> val_valid[l] && $stable(
        val_data[l*64+:64]
    ));

    idx_hold :
    assert property (@(posedge clk) disable iff (!rst_n || abort)
      idx_valid[l] && !idx_ready[l] |=> idx_valid[l] && $stable(
        idx_data[l*16+:16]
    ));

    str_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      str_count[l*3+:3] <= 3'd4 && str_pop[l*3+:3] <= str_count[l*3+:3]);
  end

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_port
    xld_hold :
    assert property (@(posedge clk) disable iff (!rst_n || abort)
      xld_valid[p] && !xld_ready[p] |=> xld_valid[p] && $stable(
        xld_entry[p*15+:15]
    ));
  end

  yold_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    yold_valid && !yold_ready |=> yold_valid && $stable(
      yold_data
  ));

  dsc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dsc_valid && !dsc_ready |=> dsc_valid && $stable(
      dsc_data
  ));

  tbl_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    tbl_valid && !tbl_ready |=> tbl_valid && $stable(
      tbl_data
  ));

  // Idle and error reporting
  busy_not_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (|arvalid) |-> !idle);

  err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |=> !err_valid);

  // No stream burst goes ahead of a held x chunk
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_hold
    stream_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      stream_hold[p] |-> req_ready[p*10+2+:6] == '0);
  end

endmodule

// Lane stream credit and request rules
module mw_fetch_stream_chk #(
    parameter int WIN_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             abort,
    input logic             req_valid,
    input logic             req_ready,
    input logic [     47:0] req_addr,
    input logic [      3:0] req_beats,
    input logic [      6:0] room,
    input logic [      1:0] head_count,
    input logic             deliver_zero,
    input logic             pending_fits,
    input logic             last,
    input logic [WIN_W-1:0] out_count,
    input logic [WIN_W-1:0] out_pop
);

  req_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    req_valid && !req_ready |=> req_valid && $stable(
      req_addr
  ) && $stable(
      req_beats
  ));

  req_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    req_valid && req_ready |=> {3'd0, req_beats} <= room);

  // Only a credited beat is read, except the last one of the stream
  head_credited :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    head_count != 2'd0 |-> !deliver_zero || last);

  // Requested elements not yet delivered stay within their counter
  pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n || abort) pending_fits);

  pop_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) out_pop <= out_count);

endmodule

// Lane stream buffer accounting
module mw_fetch_stage_chk #(
    parameter int DEPTH   = 32,
    parameter int COUNT_W = 6,
    parameter int HEADS   = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               head_pop,
    input logic [COUNT_W-1:0] stored,
    input logic [COUNT_W-1:0] room,
    input logic [        1:0] head_count,
    input logic               inflight
);

  accounting :
  assert property (@(posedge clk) disable iff (!rst_n) int'(stored) + int'(room) <= DEPTH);

  write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    in_valid |-> int'(stored) + int'(room) < DEPTH);

  head_slots :
  assert property (@(posedge clk) disable iff (!rst_n) int'(head_count) + int'(inflight) <= 2);

  // One head lands a beat only once it is empty
  if (HEADS == 1) begin : g_one_head
    one_head :
    assert property (@(posedge clk) disable iff (!rst_n) head_count <= 2'd1);
  end

  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || flush) head_pop |-> head_count != 2'd0);

endmodule

bind mw_fetch mw_fetch_chk #(
    .LANES   (LANES),
    .RD_PORTS(RD_PORTS)
) u_mw_fetch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .abort     (abort),
    .idle      (idle),
    .arvalid   (m_axi_rd_arvalid),
    .val_valid (m_val_valid),
    .val_ready (m_val_ready),
    .val_data  (m_val_data),
    .idx_valid (m_idx_valid),
    .idx_ready (m_idx_ready),
    .idx_data  (m_idx_data),
    .str_count (m_str_count),
    .str_pop   (s_str_pop),
    .xld_valid (m_xld_valid),
    .xld_ready (m_xld_ready),
    .xld_entry (m_xld_entry),
    .yold_valid(m_yold_rsp_valid),
    .yold_ready(m_yold_rsp_ready),
    .yold_data (m_yold_rsp_data),
    .dsc_valid (m_dsc_rsp_valid),
    .dsc_ready (m_dsc_rsp_ready),
    .dsc_data  (m_dsc_rsp_data),
    .tbl_valid (m_tbl_rsp_valid),
    .tbl_ready (m_tbl_rsp_ready),
    .tbl_data  (m_tbl_rsp_data),
    .err_valid (m_rd_err_valid),
    .stream_hold(stream_hold),
    .req_ready (req_ready)
);

bind mw_fetch_stream mw_fetch_stream_chk #(
    .WIN_W(WIN_W)
) u_mw_fetch_stream_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .abort       (abort),
    .req_valid   (m_req_valid),
    .req_ready   (m_req_ready),
    .req_addr    (m_req_addr),
    .req_beats   (m_req_beats),
    .room        (7'(room)),
    .head_count  (head_count),
    .deliver_zero(deliver_zero),
    .pending_fits(64'(pending_reg) + 64'(credit_used) < (64'd1 << PENDING_W)),
    .last        (last_reg),
    .out_count   (out_count),
    .out_pop     (out_pop)
);

bind mw_fetch_stage mw_fetch_stage_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .HEADS  (HEADS)
) u_mw_fetch_stage_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .head_pop  (head_pop),
    .stored    (stored_reg),
    .room      (room_reg),
    .head_count(head_count_reg),
    .inflight  (inflight_reg)
);
