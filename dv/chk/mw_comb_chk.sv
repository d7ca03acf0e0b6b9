// Cross-lane combiner checker

`include "mw_defs.vh"

module mw_comb_chk #(
    parameter int LANES    = 16,
    parameter int CONTEXTS = 48,
    parameter int ADDERS   = 2,
    parameter int UPD_RATE = 2
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [                    LANES-1:0] s_upd_valid,
    input logic [                    LANES-1:0] s_upd_ready,
    input logic [           LANES*`MW_FP_W-1:0] s_upd_data,
    input logic [          LANES*`MW_ROW_W-1:0] s_upd_row,
    input logic [                    LANES-1:0] s_upd_tile_end,
    input logic                                 s_order_valid,
    input logic                                 s_order_ready,
    input logic [                    LANES-1:0] s_order_mask,
    input logic [                    LANES-1:0] s_order_start,
    input logic [                    LANES-1:0] s_order_phase,
    input logic [          LANES*`MW_ROW_W-1:0] s_order_row,
    input logic                                 s_order_tile_end,
    input logic [                    LANES-1:0] m_upd_valid,
    input logic [                    LANES-1:0] m_upd_ready,
    input logic [           LANES*`MW_FP_W-1:0] m_upd_data,
    input logic [          LANES*`MW_ROW_W-1:0] m_upd_row,
    input logic [                    LANES-1:0] m_upd_tile_end,
    input logic                                 job_fmt,
    input logic                                 abort,
    input logic                                 idle,
    input logic [                    LANES-1:0] ticket_push,
    input logic [                    LANES-1:0] ticket_room,
    input logic [    LANES*$clog2(LANES+1)-1:0] ticket_push_pos,
    input logic [                         31:0] free_count,
    input logic [                          1:0] free_take,
    input logic                                 new_first,
    input logic                                 new_second,
    input logic [         $clog2(CONTEXTS)-1:0] free_first,
    input logic [         $clog2(CONTEXTS)-1:0] free_second,
    input logic                                 close_valid,
    input logic [          $clog2(LANES+1)-1:0] close_count,
    input logic                                 orphan,
    input logic [                 CONTEXTS-1:0] ctx_alloc,
    input logic [                 CONTEXTS-1:0] ctx_busy,
    input logic [                `MW_ROW_W-1:0] ctx_row         [CONTEXTS],
    input logic [                   ADDERS-1:0] s2_merge,
    input logic [                   ADDERS-1:0] s2_load,
    input logic [  ADDERS*$clog2(CONTEXTS)-1:0] s2_merge_ctx,
    input logic [  ADDERS*$clog2(CONTEXTS)-1:0] s2_load_ctx,
    input logic [                   ADDERS-1:0] merge_pick,
    input logic [                   ADDERS-1:0] load_pick,
    input logic [         ADDERS*`MW_ROW_W-1:0] merge_value_row,
    input logic [         ADDERS*`MW_ROW_W-1:0] load_value_row,
    input logic [                   ADDERS-1:0] add_done,
    input logic [  ADDERS*$clog2(CONTEXTS)-1:0] add_done_ctx,
    input logic [                          1:0] ahead,
    input logic [                 UPD_RATE-1:0] send,
    input logic [UPD_RATE*$clog2(CONTEXTS)-1:0] send_ctx,
    input logic                                 token_launch
);
  localparam int ROW_W = `MW_ROW_W;
  localparam int FP_W = `MW_FP_W;
  localparam int CTX_W = $clog2(CONTEXTS);
  localparam int CNT_W = $clog2(LANES + 1);

  logic block;
  logic [LANES-1:0] row_fire;
  logic [LANES-1:0] token_fire;

  assign block = (job_fmt == `MW_FMT_BLOCK);
  assign row_fire = m_upd_valid & m_upd_ready & ~m_upd_tile_end;
  assign token_fire = m_upd_valid & m_upd_ready & m_upd_tile_end;

  // Ports whose end token of the output tile has gone
  logic [LANES-1:0] ended;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || !block) begin
      ended <= '0;
    end else if ((ended | token_fire) == {LANES{1'b1}}) begin
      ended <= '0;
    end else begin
      ended <= ended | token_fire;
    end
  end

  // Rows loaded into the ports in the tile, and the last of them
  logic [31:0] loaded;
  logic [ROW_W-1:0] loaded_row;
  logic [ROW_W-1:0] turn_row;
  logic [ROW_W-1:0] other_row;
  int turn;
  int other;
  logic pair_sent;

  assign turn = int'(loaded % UPD_RATE);
  assign other = (turn + 1) % UPD_RATE;
  assign turn_row = ctx_row[send_ctx[turn*CTX_W+:CTX_W]];
  assign other_row = ctx_row[send_ctx[other*CTX_W+:CTX_W]];
  assign pair_sent = $countones(send) > 1;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || token_launch) begin
      loaded <= '0;
    end else if (send != '0) begin
      loaded <= loaded + 32'($countones(send));
      loaded_row <= pair_sent ? other_row : turn_row;
    end
  end

  // Rows taken from each port in the tile, and the last of them
  logic [31:0] port_rows[UPD_RATE];
  logic [ROW_W-1:0] port_last[UPD_RATE];

  always_ff @(posedge clk) begin
    for (int p = 0; p < UPD_RATE; p++) begin
      if (!rst_n || abort || !block || (ended | token_fire) == {LANES{1'b1}}) begin
        port_rows[p] <= '0;
      end else if (row_fire[p]) begin
        port_rows[p] <= port_rows[p] + 1;
        port_last[p] <= m_upd_row[p*ROW_W+:ROW_W];
      end
    end
  end

  // Nothing is accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && block |-> !s_upd_ready && !m_upd_valid && !s_order_ready);

  // Handshakes on every port
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      a_upd_in_hold :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_upd_valid[l] && !s_upd_ready[l] |=> s_upd_valid[l] && $stable(
          s_upd_data[l*FP_W+:FP_W]
      ) && $stable(
          s_upd_row[l*ROW_W+:ROW_W]
      ) && $stable(
          s_upd_tile_end[l]
      ));

      a_upd_out_hold :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          m_upd_valid[l] && !m_upd_ready[l] |=> m_upd_valid[l] && $stable(
          m_upd_data[l*FP_W+:FP_W]
      ) && $stable(
          m_upd_row[l*ROW_W+:ROW_W]
      ) && $stable(
          m_upd_tile_end[l]
      ));

      a_ticket_pos :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          ticket_push[l] |-> ticket_push_pos[l*CNT_W+:CNT_W] < CNT_W'(LANES));
    end
  endgenerate

  a_order_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_order_valid && !s_order_ready |=> s_order_valid && $stable(
      {s_order_mask, s_order_start, s_order_phase & s_order_mask, s_order_row, s_order_tile_end}
  ));

  // Order entries come only in the block format, a tile end with mask 0
  a_order_block :
  assert property (@(posedge clk) disable iff (!rst_n || abort) s_order_valid |-> block);

  a_order_tile_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_order_valid && s_order_tile_end |-> s_order_mask == '0);

  a_order_start_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_order_valid |-> (s_order_start & ~s_order_mask) == '0);

  // A continuation follows a row of the same tile
  a_no_orphan :
  assert property (@(posedge clk) disable iff (!rst_n || abort) !orphan);

  // Rows leave on the update-rate ports only, and never between end tokens
  a_row_ports :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      block |-> (m_upd_valid & ~m_upd_tile_end) >> UPD_RATE == '0);

  // Rows of a tile are loaded oldest first, in increasing row order, in turn over the ports
  a_send_turn :
  assert property (@(posedge clk) disable iff (!rst_n || abort) send != '0 |-> send[turn]);

  a_send_rising :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      send != '0 && loaded != '0 |-> turn_row > loaded_row);

  a_send_pair_rising :
  assert property (@(posedge clk) disable iff (!rst_n || abort) pair_sent |-> other_row > turn_row);

  a_send_no_token :
  assert property (@(posedge clk) disable iff (!rst_n || abort) !(token_launch && send != '0));

  // Every row port delivers its rows in increasing order, none more than one row behind
  generate
    for (l = 0; l < UPD_RATE; l = l + 1) begin : g_port
      a_port_rising :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          block && row_fire[l] && port_rows[l] != '0 |->
          m_upd_row[l*ROW_W+:ROW_W] > port_last[l]);

      a_port_balance :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          block && token_fire != '0 && ended == '0 |->
          port_rows[0] == port_rows[l] || port_rows[0] == port_rows[l] + 1);
    end
  endgenerate

  a_no_row_in_tile_end :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      block && row_fire != '0 |-> ended == '0 && (m_upd_valid & m_upd_tile_end) == '0);

  // Storage never overflows
  a_ticket_room :
  assert property (@(posedge clk) disable iff (!rst_n || abort) (ticket_push & ~ticket_room) == '0);

  a_free_take :
  assert property (@(posedge clk) disable iff (!rst_n || abort) 32'(free_take) <= free_count);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count + 32'($countones(
      ctx_alloc
  )) == 32'(CONTEXTS));

  a_alloc_first :
  assert property (@(posedge clk) disable iff (!rst_n || abort) new_first |-> !ctx_alloc[free_first]);

  a_alloc_second :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      new_second |-> !ctx_alloc[free_second] && free_second != free_first);

  a_close_count :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      close_valid |-> close_count != '0 && close_count <= CNT_W'(LANES));

  a_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) ahead != 2'd3);

  // Every consumed segment belongs to the row of its context
  genvar a;
  generate
    for (a = 0; a < ADDERS; a = a + 1) begin : g_slot
      a_merge_row :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s2_merge[a] |-> merge_value_row[a*ROW_W+:ROW_W] == ctx_row[s2_merge_ctx[a*CTX_W+:CTX_W]]);

      a_load_row :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s2_load[a] |-> load_value_row[a*ROW_W+:ROW_W] == ctx_row[s2_load_ctx[a*CTX_W+:CTX_W]]);

      // The context selects of the adder operands hold between picks
      a_merge_select_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !merge_pick[a] |=> $stable(s2_merge_ctx[a*CTX_W+:CTX_W]));

      a_load_select_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          !load_pick[a] |=> $stable(s2_load_ctx[a*CTX_W+:CTX_W]));

      a_result_busy :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          add_done[a] |-> ctx_busy[add_done_ctx[a*CTX_W+:CTX_W]]);
    end
  endgenerate

  // An idle unit offers nothing
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      idle && block |-> m_upd_valid == '0 && ctx_alloc == '0);

endmodule

bind mw_comb mw_comb_chk #(
    .LANES   (LANES),
    .CONTEXTS(CONTEXTS),
    .ADDERS  (ADDERS),
    .UPD_RATE(UPD_RATE)
) u_mw_comb_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_upd_valid     (s_upd_valid),
    .s_upd_ready     (s_upd_ready),
    .s_upd_data      (s_upd_data),
    .s_upd_row       (s_upd_row),
    .s_upd_tile_end  (s_upd_tile_end),
    .s_order_valid   (s_order_valid),
    .s_order_ready   (s_order_ready),
    .s_order_mask    (s_order_mask),
    .s_order_start   (s_order_start),
    .s_order_phase   (s_order_phase),
    .s_order_row     (s_order_row),
    .s_order_tile_end(s_order_tile_end),
    .m_upd_valid     (m_upd_valid),
    .m_upd_ready     (m_upd_ready),
    .m_upd_data      (m_upd_data),
    .m_upd_row       (m_upd_row),
    .m_upd_tile_end  (m_upd_tile_end),
    .job_fmt         (job_fmt),
    .abort           (abort),
    .idle            (idle),
    .ticket_push     (ticket_push),
    .ticket_room     (ticket_room),
    .ticket_push_pos (ticket_push_pos),
    .free_count      (32'(free_count)),
    .free_take       (free_take),
    .new_first       (new_first),
    .new_second      (new_second),
    .free_first      (free_first),
    .free_second     (free_second),
    .close_valid     (close_valid),
    .close_count     (close_count),
    .orphan          (orphan),
    .ctx_alloc       (ctx_alloc_reg),
    .ctx_busy        (ctx_busy_reg),
    .ctx_row         (ctx_row_reg),
    .s2_merge        (s2_merge_reg),
    .s2_load         (s2_load_reg),
    .s2_merge_ctx    (s2_merge_ctx_reg),
    .s2_load_ctx     (s2_load_ctx_reg),
    .merge_pick      (merge_pick),
    .load_pick       (load_pick),
    .merge_value_row (merge_value_row),
    .load_value_row  (load_value_row),
    .add_done        (add_done),
    .add_done_ctx    (add_done_ctx),
    .ahead           (ahead_reg),
    .send            (send),
    .send_ctx        (send_ctx),
    .token_launch    (token_launch)
);

// Bank enables for the power figures
bind mw_comb mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2 * ADDERS)
) u_en_issue (
    .clk  (clk),
    .en   ({load_pick, merge_pick}),
    .valid({load_found[ADDERS-1:0], merge_found[ADDERS-1:0]})
);

bind mw_comb mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(ADDERS * `MW_FP_ADD_LAT)
) u_en_tags (
    .clk  (clk),
    .en   (tag_load),
    .valid(tag_load)
);

bind mw_comb mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(UPD_RATE + 2 + 2 * ADDERS)
) u_en_rows (
    .clk  (clk),
    .en   ({send, new_second, new_first, add_done, s2_load_reg}),
    .valid({send, new_second, new_first, add_done, s2_load_reg})
);

bind mw_comb_order mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(1)
) u_en_head (
    .clk  (clk),
    .en   (head_load),
    .valid(queue_valid)
);

// A window entry moves down only from an occupied entry above it
bind mw_comb_lane mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(WINDOW)
) u_en_window (
    .clk  (clk),
    .en   (shift_load | append_load),
    .valid(({1'b0, entry_valid[WINDOW-1:1]} & shift_load) | append_load)
);
