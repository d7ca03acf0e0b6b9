// y buffer checker

`include "mw_defs.vh"

module mw_ybuf_chk #(
    parameter int LANES = 16,
    parameter int TILE_ENTRIES = 16384,
    parameter int UPD_RATE = 2,
    parameter int SUM_AGE = 3,
    parameter int LAST_AGE = 6
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_ytile_valid,
    input logic                       s_ytile_ready,
    input logic [      `MW_ROW_W-1:0] s_ytile_rows,
    input logic [      `MW_DIM_W-1:0] s_ytile_cols,
    input logic [ `MW_AXI_ADDR_W-1:0] s_ytile_addr,
    input logic                       m_ytile_issued,
    input logic [          LANES-1:0] s_upd_valid,
    input logic [          LANES-1:0] s_upd_ready,
    input logic [LANES*`MW_ROW_W-1:0] s_upd_row,
    input logic [ LANES*`MW_FP_W-1:0] s_upd_data,
    input logic [          LANES-1:0] s_upd_tile_end,
    input logic                       s_rmark_valid,
    input logic                       s_rmark_ready,
    input logic [      `MW_ROW_W-1:0] s_rmark_upto,
    input logic [          LANES-1:0] s_rmark_set,
    input logic [LANES*`MW_ROW_W-1:0] s_rmark_row,
    input logic                       s_rmark_final,
    input logic                       m_yold_req_valid,
    input logic                       m_yold_req_ready,
    input logic [ `MW_AXI_ADDR_W-1:0] m_yold_req_addr,
    input logic [                3:0] m_yold_req_beats,
    input logic                       s_yold_rsp_ready,
    input logic                       m_wb_valid,
    input logic                       m_wb_ready,
    input logic [ `MW_AXI_ADDR_W-1:0] m_wb_addr,
    input logic [                2:0] m_wb_len,
    input logic                       m_wb_last_of_job,
    input logic                       m_wbd_valid,
    input logic                       m_wbd_ready,
    input logic [ `MW_AXI_DATA_W-1:0] m_wbd_data,
    input logic [ `MW_AXI_STRB_W-1:0] m_wbd_strb,
    input logic                       m_wbd_last,
    input logic                       job_prec,
    input logic                       abort,
    input logic                       idle,
    input logic                       tile_active_reg,
    input logic [      `MW_ROW_W-1:0] tile_rows_reg,
    input logic [      `MW_ROW_W-1:0] upto_reg,
    input logic [      `MW_ROW_W-1:0] frontier_reg,
    input logic                       group_issue,
    input logic [       UPD_RATE-1:0] add_valid,
    input logic [       UPD_RATE-1:0] write_valid,
    input logic                       ecc_hold,
    input logic                       sweep,
    input logic                       scrub,
    input logic                       m_inject_done,
    input logic                       m_ecc_err_valid,
    input logic [      `MW_ROW_W-1:0] m_ecc_err_entry,
    input logic                       tile_fire,
    input logic [       UPD_RATE-1:0] head_load,
    input logic [       UPD_RATE-1:0] tail_load,
    input logic [       UPD_RATE-1:0] queue_pop,
    input logic [                1:0] queue_count     [UPD_RATE],
    input logic [       UPD_RATE-1:0] slot_valid,
    input logic [       UPD_RATE-1:0] issue,
    input logic [       UPD_RATE-1:0] age_valid       [1:LAST_AGE],
    input logic [          SUM_AGE:1] group_valid,
    input logic                       open,
    input logic [          LANES-1:0] ended,
    input logic [          LANES-1:0] accept,
    input logic [          LANES-1:0] port_pop,
    input logic [          LANES-1:0] front_fill,
    input logic [          LANES-1:0] front_move,
    input logic [          LANES-1:0] back_fill,
    input logic [          LANES-1:0] front_held,
    input logic [          LANES-1:0] front_end,
    input logic [LANES*`MW_ROW_W-1:0] front_row,
    input logic [ LANES*`MW_FP_W-1:0] front_data,
    input logic [          LANES-1:0] back_held,
    input logic [          LANES-1:0] back_end,
    input logic [LANES*`MW_ROW_W-1:0] back_row,
    input logic [ LANES*`MW_FP_W-1:0] back_data
);

  localparam int RW = `MW_ROW_W;
  localparam int FW = `MW_FP_W;
  localparam int PROBES = UPD_RATE * (3 + LAST_AGE) + SUM_AGE + 1;

  // Update queues, slots, the update pipeline, the group pipeline and the row tile
  logic [PROBES-1:0] probe_en;
  logic [PROBES-1:0] probe_valid;

  always_comb begin
    for (int u = 0; u < UPD_RATE; u++) begin
      probe_en[u]                   = head_load[u];
      probe_valid[u]                = head_load[u];
      probe_en[UPD_RATE+u]          = tail_load[u];
      probe_valid[UPD_RATE+u]       = tail_load[u];
      probe_en[2*UPD_RATE+u]        = queue_pop[u];
      probe_valid[2*UPD_RATE+u]     = queue_count[u] != 2'd0;
      probe_en[3*UPD_RATE+u]        = issue[u];
      probe_valid[3*UPD_RATE+u]     = slot_valid[u];
      for (int a = 2; a <= LAST_AGE; a++) begin
        probe_en[(2+a)*UPD_RATE+u]    = age_valid[a-1][u];
        probe_valid[(2+a)*UPD_RATE+u] = age_valid[a-1][u];
      end
    end
    probe_en[(3+LAST_AGE)*UPD_RATE] = group_issue;
    probe_valid[(3+LAST_AGE)*UPD_RATE] = group_issue;
    for (int a = 2; a <= SUM_AGE; a++) begin
      probe_en[(3+LAST_AGE)*UPD_RATE+a-1]    = group_valid[a-1];
      probe_valid[(3+LAST_AGE)*UPD_RATE+a-1] = group_valid[a-1];
    end
    probe_en[PROBES-1] = tile_fire;
    probe_valid[PROBES-1] = tile_fire;
  end

  mw_en_probe #(
      .KIND ("datapath"),
      .WIDTH(PROBES)
  ) u_en_probe (
      .clk  (clk),
      .en   (probe_en),
      .valid(probe_valid)
  );

  // Port skids, the tile end flags and the row and data of updates
  logic [3*LANES-1:0] skid_en;
  logic [3*LANES-1:0] skid_valid;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      skid_en[l] = front_fill[l] || front_move[l];
      skid_valid[l] = front_fill[l] ? s_upd_valid[l] : back_held[l];
      skid_en[LANES+l] = front_move[l] ? !back_end[l] : front_fill[l] && !s_upd_tile_end[l];
      skid_valid[LANES+l] = front_move[l] ? back_held[l] : s_upd_valid[l];
      skid_en[2*LANES+l] = back_fill[l];
      skid_valid[2*LANES+l] = s_upd_valid[l];
    end
  end

  mw_en_probe #(
      .KIND ("datapath"),
      .WIDTH(3 * LANES)
  ) u_skid_en_probe (
      .clk  (clk),
      .en   (skid_en),
      .valid(skid_valid)
  );

  // Nothing accepted or offered in reset
  a_no_accept_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_ytile_ready && s_upd_ready == 0 &&
      !s_rmark_ready && !s_yold_rsp_ready)
  else $error("mw_ybuf_chk %m: ready in reset");
  a_no_offer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_wb_valid && !m_wbd_valid && !m_yold_req_valid)
  else $error("mw_ybuf_chk %m: valid in reset");

  // Outputs held until taken
  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      m_wb_valid && !m_wb_ready |=> abort || ecc_hold || (m_wb_valid && $stable(
      m_wb_addr
  ) && $stable(
      m_wb_len
  ) && $stable(
      m_wb_last_of_job
  )))
  else $error("mw_ybuf_chk %m: burst dropped while stalled");
  a_wbd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wbd_valid && !m_wbd_ready |=> m_wbd_valid && $stable(
      m_wbd_data
  ) && $stable(
      m_wbd_strb
  ) && $stable(
      m_wbd_last
  ))
  else $error("mw_ybuf_chk %m: write beat dropped while stalled");
  a_yold_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      m_yold_req_valid && !m_yold_req_ready |=> abort || (m_yold_req_valid &&
      $stable(
      m_yold_req_addr
  ) && $stable(
      m_yold_req_beats
  )))
  else $error("mw_ybuf_chk %m: y_old request dropped while stalled");

  // Bursts stay inside one 256-byte block
  a_wb_align :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wb_valid |-> m_wb_addr[4:0] == 0 && int'(m_wb_addr[7:5]) + int'(m_wb_len) <= 7)
  else $error("mw_ybuf_chk %m: burst at %h length %0d crosses 256 bytes", m_wb_addr, m_wb_len);
  a_yold_align :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_yold_req_valid |-> m_yold_req_addr[4:0] == 0 && m_yold_req_beats != 0 &&
      int'(m_yold_req_addr[7:5]) + int'(m_yold_req_beats) <= 8)
  else
    $error("mw_ybuf_chk %m: y_old request at %h of %0d beats", m_yold_req_addr, m_yold_req_beats);

  // No burst offered during an abort
  a_no_burst_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !m_wb_valid)
  else $error("mw_ybuf_chk %m: burst offered during abort");

  // Beats follow their burst and carry a row
  int aw_beats;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_beats <= 0;
    end else begin
      aw_beats <= aw_beats + ((m_wb_valid && m_wb_ready) ? int'(m_wb_len) + 1 : 0) -
          ((m_wbd_valid && m_wbd_ready) ? 1 : 0);
    end
  end
  a_beat_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_wbd_valid |-> aw_beats > 0)
  else $error("mw_ybuf_chk %m: write beat before its burst");
  a_beat_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_wbd_valid |-> m_wbd_strb != 0)
  else $error("mw_ybuf_chk %m: write beat with no row");

  // No burst offered after an uncorrectable word until the abort
  a_no_burst_after_ecc :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_hold |-> !m_wb_valid)
  else $error("mw_ybuf_chk %m: burst offered after an uncorrectable word");

  // Error entries name a row of the buffer
  a_ecc_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ecc_err_valid |-> int'(m_ecc_err_entry) < TILE_ENTRIES)
  else $error("mw_ybuf_chk %m: error entry %0d", m_ecc_err_entry);

  // One injection done pulse per write
  a_inject_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) m_inject_done |=> !m_inject_done)
  else $error("mw_ybuf_chk %m: injection done longer than one cycle");

  // No row tile starts during the bank sweep
  a_sweep_no_tile :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      sweep |-> !s_ytile_ready && !tile_active_reg)
  else $error("mw_ybuf_chk %m: row tile during the bank sweep");

  // No row tile starts between an uncorrectable word and the sweep that rewrites it
  a_sweep_after_failure :
  assert property (@(posedge clk) disable iff (!rst_n || abort) scrub |-> !s_ytile_ready)
  else $error("mw_ybuf_chk %m: row tile taken before the sweep after an uncorrectable word");

  // Follow every row tile from its handshake through its last burst to its issued pulse
  // The ring of last bytes has room for 16 row tiles, one more than the sequencer lets out.
  localparam int AW = `MW_AXI_ADDR_W;
  localparam int TILE_RING = 16;

  logic [AW-1:0] tile_last_byte   [TILE_RING];
  int            tiles_taken;
  int            tiles_written;
  int            tiles_issued;
  logic          tile_take;
  logic [AW-1:0] tile_bytes;
  logic [AW-1:0] oldest_last_byte;
  logic [AW-1:0] burst_end;
  logic          last_burst_take;

  always_comb begin
    tile_take = s_ytile_valid && s_ytile_ready && !abort;
    tile_bytes = AW'(s_ytile_rows) << (job_prec == `MW_PREC_B32 ? 2 : 3);
    oldest_last_byte = tile_last_byte[tiles_written%TILE_RING];
    burst_end = m_wb_addr + AW'((int'(m_wb_len) + 1) * 32);
    last_burst_take = m_wb_valid && m_wb_ready && tiles_written < tiles_taken &&
        oldest_last_byte >= m_wb_addr && oldest_last_byte < burst_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      tiles_taken   <= 0;
      tiles_written <= 0;
      tiles_issued  <= 0;
    end else begin
      if (tile_take) tile_last_byte[tiles_taken%TILE_RING] <= s_ytile_addr + tile_bytes - 1'b1;
      tiles_taken   <= tiles_taken + int'(tile_take);
      tiles_written <= tiles_written + int'(last_burst_take);
      tiles_issued  <= tiles_issued + int'(m_ytile_issued);
    end
  end

  a_tile_ring :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      tile_take |-> tiles_taken - tiles_written < TILE_RING)
  else $error("mw_ybuf_chk %m: more than %0d row tiles without their last burst", TILE_RING - 1);

  // One issued pulse per row tile, each after the last burst of its own row tile
  a_issued_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      m_ytile_issued |-> tiles_issued < tiles_taken)
  else
    $error(
        "mw_ybuf_chk %m: row tile issued with none pending, %0d taken and %0d issued",
        tiles_taken,
        tiles_issued
    );
  a_issued_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      m_ytile_issued |-> tiles_issued < tiles_written + int'(last_burst_take))
  else
    $error(
        "mw_ybuf_chk %m: row tile issued before its last burst, %0d written and %0d issued",
        tiles_written + int'(last_burst_take),
        tiles_issued
    );

  // Count row tiles issued in the cycle after another
  logic issued_reg;
  int   issued_pairs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_reg   <= 1'b0;
      issued_pairs <= 0;
    end else begin
      issued_reg   <= m_ytile_issued;
      issued_pairs <= issued_pairs + int'(m_ytile_issued && issued_reg);
    end
  end

  c_issued_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) m_ytile_issued && issued_reg);

  // Fail a run that asks for more back-to-back row tiles than it saw
  // A case gives +issued_pairs=N so that it cannot stop exercising the condition unnoticed.
  int issued_pairs_wanted;

  final begin
    if ($value$plusargs("issued_pairs=%d", issued_pairs_wanted)) begin
      $display("mw_ybuf_chk %m: %0d row tiles issued in the cycle after another, %0d wanted",
               issued_pairs, issued_pairs_wanted);
      if (issued_pairs < issued_pairs_wanted)
        $display("FAIL mw_ybuf_chk %m: fewer row tiles issued back to back than wanted");
    end
  end

  // Row tiles fit the buffer
  a_ytile_range :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_ytile_valid |-> s_ytile_rows != 0 && int'(s_ytile_rows) <= TILE_ENTRIES && s_ytile_cols != 0)
  else $error("mw_ybuf_chk %m: row tile of %0d rows", s_ytile_rows);

  // Marks move forward and name rows below upto
  a_mark_final :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_rmark_valid && s_rmark_ready && s_rmark_final |-> s_rmark_upto == tile_rows_reg)
  else $error("mw_ybuf_chk %m: final mark upto %0d", s_rmark_upto);
  a_mark_forward :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_rmark_valid && s_rmark_ready |-> s_rmark_upto >= upto_reg)
  else $error("mw_ybuf_chk %m: mark moves back");

  // Frontier stays behind the dealt rows
  a_frontier_dealt :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      group_issue |-> frontier_reg < upto_reg && tile_active_reg)
  else $error("mw_ybuf_chk %m: frontier %0d passes upto %0d", frontier_reg, upto_reg);

  // Adder output lines up with the write slot
  a_add_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || abort) add_valid == write_valid)
  else $error("mw_ybuf_chk %m: adder output and write slot differ");

  // Idle holds nothing
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !m_wb_valid && !m_wbd_valid)
  else $error("mw_ybuf_chk %m: idle while writing");

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      a_upd_range :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_upd_valid[l] && s_upd_ready[l] && !s_upd_tile_end[l] |->
          s_upd_row[l*RW+:RW] < tile_rows_reg)
      else $error("mw_ybuf_chk %m: lane %0d update row out of the tile", l);

      a_mark_rows :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_rmark_valid && s_rmark_set[l] |-> s_rmark_row[l*RW+:RW] < s_rmark_upto)
      else $error("mw_ybuf_chk %m: mark row at or above upto");

      // Port ready leads the skid, so an accepted entry always finds room
      a_skid_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_upd_valid[l] && s_upd_ready[l] |-> !back_held[l] && accept[l])
      else $error("mw_ybuf_chk %m: lane %0d update accepted into a full skid", l);
      a_skid_front_first :
      assert property (@(posedge clk) disable iff (!rst_n) back_held[l] |-> front_held[l])
      else $error("mw_ybuf_chk %m: lane %0d skid back entry without a front entry", l);

      // Entries leave in the order they arrived
      a_skid_enter_front :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          accept[l] && (!front_held[l] || (port_pop[l] && !back_held[l])) |=>
          front_held[l] && front_end[l] == $past(
          s_upd_tile_end[l]
      ) && (front_end[l] || (front_row[l*RW+:RW] == $past(
          s_upd_row[l*RW+:RW]
      ) && front_data[l*FW+:FW] == $past(
          s_upd_data[l*FW+:FW]
      ))))
      else $error("mw_ybuf_chk %m: lane %0d update lost on its way to the skid front", l);
      a_skid_enter_back :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          accept[l] && front_held[l] && !port_pop[l] |=> back_held[l] && back_end[l] == $past(
          s_upd_tile_end[l]
      ) && (back_end[l] || (back_row[l*RW+:RW] == $past(
          s_upd_row[l*RW+:RW]
      ) && back_data[l*FW+:FW] == $past(
          s_upd_data[l*FW+:FW]
      ))))
      else $error("mw_ybuf_chk %m: lane %0d update lost on its way to the skid back", l);
      a_skid_advance :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          back_held[l] && port_pop[l] |=> front_held[l] && front_end[l] == $past(
          back_end[l]
      ) && (front_end[l] || (front_row[l*RW+:RW] == $past(
          back_row[l*RW+:RW]
      ) && front_data[l*FW+:FW] == $past(
          back_data[l*FW+:FW]
      ))))
      else $error("mw_ybuf_chk %m: lane %0d skid back entry not moved to the front", l);
      a_skid_hold :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          front_held[l] && !port_pop[l] |=> front_held[l] && $stable(
          front_end[l]
      ) && (front_end[l] || ($stable(
          front_row[l*RW+:RW]
      ) && $stable(
          front_data[l*FW+:FW]
      ))))
      else $error("mw_ybuf_chk %m: lane %0d skid front changed before it left", l);

      // Count entries in and out of each skid
      int skid_in;
      int skid_out;
      always_ff @(posedge clk) begin
        if (!rst_n || abort) begin
          skid_in  <= 0;
          skid_out <= 0;
        end else begin
          skid_in  <= skid_in + int'(accept[l]);
          skid_out <= skid_out + int'(port_pop[l]);
        end
      end
      a_skid_count :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          skid_in - skid_out == int'(front_held[l]) + int'(back_held[l]))
      else
        $error(
            "mw_ybuf_chk %m: lane %0d skid holds %0d entries, %0d in and %0d out",
            l,
            int'(front_held[l]) + int'(back_held[l]),
            skid_in,
            skid_out
        );

      // Every held entry belongs to the open column tile of its port
      a_skid_open :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          front_held[l] |-> open && !ended[l])
      else $error("mw_ybuf_chk %m: lane %0d skid holds an entry outside its column tile", l);

      // A port that has passed its tile end takes nothing more in the column tile
      a_closed_after_end :
      assert property (@(posedge clk) disable iff (!rst_n || abort)
          s_upd_valid[l] && s_upd_ready[l] && s_upd_tile_end[l] |=> !s_upd_ready[l] || abort)
      else $error("mw_ybuf_chk %m: lane %0d ready in the cycle after its tile end", l);
      a_closed_while_ended :
      assert property (@(posedge clk) disable iff (!rst_n || abort) ended[l] |-> !s_upd_ready[l])
      else $error("mw_ybuf_chk %m: lane %0d ready after it ended the column tile", l);
    end
  endgenerate

endmodule

bind mw_ybuf mw_ybuf_chk #(
    .LANES       (LANES),
    .TILE_ENTRIES(TILE_ENTRIES),
    .UPD_RATE    (UPD_RATE),
    .SUM_AGE     (SUM_AGE),
    .LAST_AGE    (LAST_AGE)
) u_mw_ybuf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_ytile_valid   (s_ytile_valid),
    .s_ytile_ready   (s_ytile_ready),
    .s_ytile_rows    (s_ytile_rows),
    .s_ytile_cols    (s_ytile_cols),
    .s_ytile_addr    (s_ytile_addr),
    .m_ytile_issued  (m_ytile_issued),
    .s_upd_valid     (s_upd_valid),
    .s_upd_ready     (s_upd_ready),
    .s_upd_row       (s_upd_row),
    .s_upd_data      (s_upd_data),
    .s_upd_tile_end  (s_upd_tile_end),
    .s_rmark_valid   (s_rmark_valid),
    .s_rmark_ready   (s_rmark_ready),
    .s_rmark_upto    (s_rmark_upto),
    .s_rmark_set     (s_rmark_set),
    .s_rmark_row     (s_rmark_row),
    .s_rmark_final   (s_rmark_final),
    .m_yold_req_valid(m_yold_req_valid),
    .m_yold_req_ready(m_yold_req_ready),
    .m_yold_req_addr (m_yold_req_addr),
    .m_yold_req_beats(m_yold_req_beats),
    .s_yold_rsp_ready(s_yold_rsp_ready),
    .m_wb_valid      (m_wb_valid),
    .m_wb_ready      (m_wb_ready),
    .m_wb_addr       (m_wb_addr),
    .m_wb_len        (m_wb_len),
    .m_wb_last_of_job(m_wb_last_of_job),
    .m_wbd_valid     (m_wbd_valid),
    .m_wbd_ready     (m_wbd_ready),
    .m_wbd_data      (m_wbd_data),
    .m_wbd_strb      (m_wbd_strb),
    .m_wbd_last      (m_wbd_last),
    .job_prec        (job_prec),
    .abort           (abort),
    .idle            (idle),
    .tile_active_reg (tile_active_reg),
    .tile_rows_reg   (tile_rows_reg),
    .upto_reg        (upto),
    .frontier_reg    (frontier_reg),
    .group_issue     (group_issue),
    .add_valid       (u_upd.add_valid),
    .write_valid     (write_valid),
    .ecc_hold        (ecc_hold),
    .sweep           (sweep),
    .scrub           (u_store.scrub_reg),
    .m_inject_done   (m_inject_done),
    .m_ecc_err_valid (m_ecc_err_valid),
    .m_ecc_err_entry (m_ecc_err_entry),
    .tile_fire       (tile_fire),
    .head_load       (u_upd.head_load),
    .tail_load       (u_upd.tail_load),
    .queue_pop       (u_upd.queue_pop),
    .queue_count     (u_upd.queue_count_reg),
    .slot_valid      (u_upd.slot_valid_reg),
    .issue           (u_upd.issue),
    .age_valid       (u_upd.age_valid_reg),
    .group_valid     (group_valid_reg),
    .open            (u_upd.open),
    .ended           (ended_reg),
    .accept          (u_upd.accept),
    .port_pop        (u_upd.port_pop),
    .front_fill      (u_upd.front_fill),
    .front_move      (u_upd.front_move),
    .back_fill       (u_upd.back_fill),
    .front_held      (u_upd.front_held_reg),
    .front_end       (u_upd.front_end_reg),
    .front_row       (u_upd.front_row_reg),
    .front_data      (u_upd.front_data_reg),
    .back_held       (u_upd.back_held_reg),
    .back_end        (u_upd.back_end_reg),
    .back_row        (u_upd.back_row_reg),
    .back_data       (u_upd.back_data_reg)
);

module mw_ybuf_wb_chk #(
    parameter int WB_ROWS = 4,
    parameter int SUM_AGE = 3,
    parameter int SCALE_LAT = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        2:0] group_slot,
    input logic               yreq_load,
    input logic               start_reg,
    input logic               group_issue,
    input logic               beta_zero,
    input logic [SUM_AGE:1]   ctrl_valid,
    input logic               sum_valid,
    input logic [SCALE_LAT:1] scale_valid,
    input logic               done_valid
);

  localparam int PROBES = 3 + 2 * SUM_AGE + SCALE_LAT + 1;

  // A group starts at an element of its beat that is a multiple of WB_ROWS
  a_group_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) group_issue |-> group_slot % WB_ROWS == 0)
  else $error("mw_ybuf_wb_chk %m: group at element %0d of its beat", group_slot);

  // y_old request, addresses, group control and y_old, scaling control and the beat
  logic [PROBES-1:0] probe_en;
  logic [PROBES-1:0] probe_valid;

  always_comb begin
    probe_en[0] = yreq_load;
    probe_en[1] = start_reg || yreq_load;
    probe_en[2] = start_reg || group_issue;
    probe_en[3] = group_issue;
    probe_en[4] = group_issue && !beta_zero;
    for (int a = 2; a <= SUM_AGE; a++) begin
      probe_en[3+2*(a-1)] = ctrl_valid[a-1];
      probe_en[4+2*(a-1)] = ctrl_valid[a-1] && !beta_zero;
    end
    probe_en[3+2*SUM_AGE] = sum_valid;
    for (int a = 2; a <= SCALE_LAT; a++) probe_en[3+2*SUM_AGE+a-1] = scale_valid[a-1];
    probe_en[PROBES-1] = done_valid;
    probe_valid = probe_en;
  end

  mw_en_probe #(
      .KIND ("datapath"),
      .WIDTH(PROBES)
  ) u_en_probe (
      .clk  (clk),
      .en   (probe_en),
      .valid(probe_valid)
  );

endmodule

bind mw_ybuf_wb mw_ybuf_wb_chk #(
    .WB_ROWS  (WB_ROWS),
    .SUM_AGE  (SUM_AGE),
    .SCALE_LAT(SCALE_LAT)
) u_mw_ybuf_wb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .group_slot (group_slot),
    .yreq_load  (yreq_load),
    .start_reg  (start_reg),
    .group_issue(group_issue),
    .beta_zero  (beta_zero),
    .ctrl_valid (ctrl_valid_reg),
    .sum_valid  (sum_valid),
    .scale_valid(scale_valid_reg),
    .done_valid (done_valid)
);

// Bank command and port registers, write words, injection copies and the row count
bind mw_ybuf_store mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2 * Y_BANKS + UPD_RATE + 2)
) u_mw_ybuf_store_en_probe (
    .clk  (clk),
    .en   ({cmd_load, port_load, word_load, ecc_inject != 2'b00, tile_fire}),
    .valid({cmd_load, port_load, word_load, ecc_inject != 2'b00, tile_fire})
);

// No sum is written while the sweep holds the zero word
bind mw_ybuf_store mw_ybuf_store_chk u_mw_ybuf_store_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sweep      (sweep_reg),
    .write_valid(write_valid != 0)
);

module mw_ybuf_store_chk (
    input logic clk,
    input logic rst_n,
    input logic sweep,
    input logic write_valid
);

  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !write_valid)
  else $error("mw_ybuf_store_chk %m: sum written during the sweep");

endmodule

// Read row and checked word registers of every bank
bind mw_ybuf_bank mw_en_probe #(
    .KIND ("datapath"),
    .WIDTH(2)
) u_mw_ybuf_bank_en_probe (
    .clk  (clk),
    .en   ({read_valid, en && !we}),
    .valid({read_valid, en && !we})
);
