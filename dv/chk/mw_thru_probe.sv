// Throughput probe

`include "mw_defs.vh"

package mw_thru_pkg;

  localparam longint NONE = -1;

  // x loads of one job: the request, the first and last bank write and the end of each load
  class load_record #(
      int TILES = 128
  );
    longint req        [TILES];
    longint write_first[TILES];
    longint write_last [TILES];
    longint done       [TILES];
    int     loads;
    int     loads_done;

    function void clear();
      for (int t = 0; t < TILES; t++) begin
        req[t]         = NONE;
        write_first[t] = NONE;
        write_last[t]  = NONE;
        done[t]        = NONE;
      end
      loads      = 0;
      loads_done = 0;
    endfunction

    function bit running();
      return loads_done < loads;
    endfunction

    // Record one cycle
    // A bank write belongs to the oldest load that has not finished.
    function void record(longint now, bit fire, bit bank_write, bit finished);
      if (running() && loads_done < TILES && bank_write) begin
        if (write_first[loads_done] == NONE) write_first[loads_done] = now;
        write_last[loads_done] = now;
      end
      if (finished) begin
        if (loads_done < TILES) done[loads_done] = now;
        loads_done++;
      end
      if (fire) begin
        if (loads < TILES) req[loads] = now;
        loads++;
      end
    endfunction
  endclass

endpackage

module mw_thru_probe #(
    parameter int LANES = 16,
    parameter int BANKS = 16,
    parameter int TILES = 128
) (
    input logic             clk,
    input logic             rst_n,
    input logic             job_start,
    input logic [LANES-1:0] nnz_taken,
    input logic             xload_fire,
    input logic             xload_done,
    input logic [BANKS-1:0] bank_write,
    input logic             dtile_fire,
    input logic [LANES-1:0] lane_tile_done,
    input logic [LANES-1:0] lane_busy,
    input logic [LANES*`MW_LCYC_W-1:0] lane_class,
    input logic             dec_active,
    input logic             dec_out_stall,
    input logic             dec_order_stall,
    input logic             dec_window_wait,

    // Combiner order halts and row residency
    input logic             comb_block,
    input logic             comb_head_valid,
    input logic             comb_tile_hold,
    input logic             comb_go,
    input logic             comb_finish,
    input logic [31:0]      comb_free_count,
    input logic [31:0]      comb_starts_left,
    input logic [LANES-1:0] comb_window,
    input logic [LANES-1:0] comb_ticket_room,
    input logic [31:0]      comb_in_use,
    input logic [31:0]      comb_done_waiting,
    input logic [31:0]      comb_open_row,
    input logic             comb_oldest_valid,
    input logic [31:0]      comb_oldest_row,
    input logic [31:0]      comb_oldest_segments,
    input logic             comb_tile_end_seen,
    input logic [1:0]       comb_new_rows,
    input logic [1:0]       comb_sent_rows,
    input logic             comb_order_fire,
    input logic [LANES-1:0] comb_order_mask,
    input logic [LANES-1:0] comb_value_fire,
    input logic [LANES-1:0] comb_job_fire,
    input logic [LANES*`MW_LJOB_W-1:0] comb_job_data,
    input logic [LANES-1:0] comb_product_first,
    input logic [LANES-1:0] comb_product_last
);

  localparam longint NONE = -1;

  longint          dtile     [TILES];
  longint          end_first [TILES];
  longint          end_last  [TILES];
  longint          lane_wait [TILES];
  longint          nnz_first;
  longint          nnz_last;
  longint          job_cycle;
  int              dtiles;
  int              lane_count[LANES];
  longint          now;
  longint          x_loading;
  longint          x_other;
  longint          dec_cycles[4];
  mw_thru_pkg::load_record #(TILES) xloads = new;

  // Combiner records: halt causes, contexts in use, row residency and segment delay
  localparam int COMB_CAUSES = 6;
  localparam int COMB_BINS = 16;
  localparam int COMB_BIN_W = 32;

  longint          comb_cause[COMB_CAUSES];
  longint          comb_ticket_full[LANES];
  longint          comb_cycles;
  longint          comb_in_use_sum;
  longint          comb_in_use_max;
  longint          comb_at_limit;
  longint          comb_below_two;
  longint          comb_waiting_sum;
  longint          comb_rows;
  longint          comb_residency_sum;
  longint          comb_residency_max;
  longint          comb_residency_bin[COMB_BINS];
  longint          comb_alloc_time[$];
  longint          comb_order_time[LANES][$];
  longint          comb_value_time[LANES][$];
  longint          comb_job_time[LANES][$];
  longint          comb_first_time[LANES][$];
  longint          comb_last_time[LANES][$];
  longint          comb_part_sum[4];
  logic [`MW_LJOB_W-1:0] job_word;
  longint          comb_segments;
  longint          comb_delay_sum;
  longint          comb_delay_min;
  longint          comb_delay_max;
  longint          comb_delay_bin[COMB_BINS];
  int              comb_tile;
  longint          comb_tile_halts[TILES];
  longint          comb_tile_first[TILES];
  longint          comb_tile_last[TILES];
  longint          comb_tile_end[TILES];
  longint          comb_tile_row_low[TILES];
  longint          comb_tile_row_high[TILES];
  longint          comb_tile_wide[TILES];
  longint          comb_tile_wide_row[TILES];
  longint          comb_tile_distance[TILES];

  task automatic comb_clear();
    for (int i = 0; i < COMB_CAUSES; i++) comb_cause[i] = 0;
    for (int l = 0; l < LANES; l++) begin
      comb_ticket_full[l] = 0;
      comb_order_time[l].delete();
      comb_value_time[l].delete();
      comb_job_time[l].delete();
      comb_first_time[l].delete();
      comb_last_time[l].delete();
    end
    for (int b = 0; b < COMB_BINS; b++) begin
      comb_residency_bin[b] = 0;
      comb_delay_bin[b] = 0;
    end
    for (int t = 0; t < TILES; t++) begin
      comb_tile_halts[t] = 0;
      comb_tile_first[t] = NONE;
      comb_tile_last[t] = NONE;
      comb_tile_end[t] = NONE;
      comb_tile_row_low[t] = NONE;
      comb_tile_row_high[t] = NONE;
      comb_tile_wide[t] = 0;
      comb_tile_wide_row[t] = NONE;
      comb_tile_distance[t] = 0;
    end
    comb_alloc_time.delete();
    comb_cycles = 0;
    comb_in_use_sum = 0;
    comb_in_use_max = 0;
    comb_at_limit = 0;
    comb_below_two = 0;
    comb_waiting_sum = 0;
    comb_rows = 0;
    comb_residency_sum = 0;
    comb_residency_max = 0;
    comb_segments = 0;
    comb_delay_sum = 0;
    comb_delay_min = 0;
    for (int i = 0; i < 4; i++) comb_part_sum[i] = 0;
    comb_delay_max = 0;
    comb_tile = 0;
  endtask

  // Clear the record at the start of every job
  // Only the last job of a run is reported, and cycles are $time / 2 as in
  // mw_en_probe.
  task automatic clear();
    for (int t = 0; t < TILES; t++) begin
      dtile[t]       = NONE;
      end_first[t]   = NONE;
      end_last[t]    = NONE;
      lane_wait[t]   = NONE;
    end
    for (int l = 0; l < LANES; l++) lane_count[l] = 0;
    nnz_first  = NONE;
    nnz_last   = NONE;
    xloads.clear();
    dtiles     = 0;
    x_loading  = 0;
    x_other    = 0;
    for (int i = 0; i < 4; i++) dec_cycles[i] = 0;
    comb_clear();
  endtask

  initial begin
    clear();
    job_cycle = NONE;
  end

  // Record the events of the cycle
  always @(posedge clk) begin
    now = $time / 2;
    if (!rst_n) begin
      clear();
    end else begin
      if (job_start) begin
        clear();
        job_cycle = now;
      end
      if (nnz_taken != 0) begin
        if (nnz_first == NONE) nnz_first = now;
        nnz_last = now;
      end

      // Loads and their bank writes
      xloads.record(now, xload_fire, bank_write != 0, xload_done);

      // Split the x stalls by whether a load runs
      for (int l = 0; l < LANES; l++) begin
        if (lane_busy[l] && lane_class[l*`MW_LCYC_W+:`MW_LCYC_W] == `MW_LCYC_X) begin
          if (xloads.running()) x_loading++;
          else x_other++;
        end
      end

      // Decoder replay time and its stalls
      if (dec_active) begin
        dec_cycles[0]++;
        if (dec_out_stall) dec_cycles[1]++;
        else if (dec_order_stall) dec_cycles[2]++;
        else if (dec_window_wait) dec_cycles[3]++;
      end

      // Combiner: cause of each decoder halt on the order port
      if (comb_block && dec_active && !dec_out_stall && dec_order_stall) begin
        automatic int cause;
        automatic int tile = (comb_tile < TILES) ? comb_tile : TILES - 1;
        if (!comb_head_valid) cause = 5;
        else if (comb_tile_hold) cause = 2;
        else if (comb_starts_left != 0 && comb_free_count < 2 && comb_free_count < comb_starts_left)
          cause = 0;
        else if ((comb_window & ~comb_ticket_room) != 0) cause = 1;
        else if (comb_go && !comb_finish) cause = 3;
        else cause = 4;
        comb_cause[cause]++;
        if (cause == 1) begin
          for (int l = 0; l < LANES; l++) begin
            if (comb_window[l] && !comb_ticket_room[l]) comb_ticket_full[l]++;
          end
        end
        comb_tile_halts[tile]++;
        if (comb_tile_first[tile] == NONE) comb_tile_first[tile] = now;
        comb_tile_last[tile] = now;
        comb_tile_distance[tile] -= now;
        if (comb_tile_row_low[tile] == NONE || comb_open_row < comb_tile_row_low[tile])
          comb_tile_row_low[tile] = comb_open_row;
        if (comb_tile_row_high[tile] == NONE || comb_open_row > comb_tile_row_high[tile])
          comb_tile_row_high[tile] = comb_open_row;
        if (comb_oldest_valid && comb_oldest_segments == LANES) begin
          comb_tile_wide[tile]++;
          comb_tile_wide_row[tile] = comb_oldest_row;
        end
      end

      // Combiner: contexts in use and finished rows waiting to be sent
      if (comb_block && (comb_in_use != 0 || comb_head_valid)) begin
        comb_cycles++;
        comb_in_use_sum += comb_in_use;
        if (comb_in_use > comb_in_use_max) comb_in_use_max = comb_in_use;
        if (comb_free_count == 0) comb_at_limit++;
        if (comb_free_count < 2) comb_below_two++;
        comb_waiting_sum += comb_done_waiting;
      end
      if (comb_tile_end_seen) begin
        if (comb_tile < TILES) begin
          comb_tile_end[comb_tile] = now;
          comb_tile_distance[comb_tile] += now * comb_tile_halts[comb_tile];
        end
        comb_tile++;
      end

      // Combiner: row residency from allocation to send, both in global order
      for (int r = 0; r < comb_sent_rows && comb_alloc_time.size() != 0; r++) begin
        automatic longint residency = now - comb_alloc_time.pop_front();
        comb_rows++;
        comb_residency_sum += residency;
        if (residency > comb_residency_max) comb_residency_max = residency;
        comb_residency_bin[(residency / COMB_BIN_W < COMB_BINS) ? int'(residency / COMB_BIN_W) :
                           COMB_BINS - 1]++;
      end
      for (int r = 0; r < comb_new_rows; r++) comb_alloc_time.push_back(now);

      // Combiner: delay from a segment's order entry to its sum, per lane in lane order
      for (int l = 0; l < LANES; l++) begin
        if (comb_order_fire && comb_order_mask[l]) comb_order_time[l].push_back(now);
        if (comb_block && comb_value_fire[l]) comb_value_time[l].push_back(now);
        job_word = comb_job_data[l*`MW_LJOB_W+:`MW_LJOB_W];
        if (comb_block && comb_job_fire[l] && job_word[`MW_LJOB_SEG_FIRST] &&
            !job_word[`MW_LJOB_TILE_END] && job_word[`MW_LJOB_LEN] != 0)
          comb_job_time[l].push_back(now);
        if (comb_block && comb_product_first[l]) comb_first_time[l].push_back(now);
        if (comb_block && comb_product_last[l]) comb_last_time[l].push_back(now);
        if (comb_order_time[l].size() != 0 && comb_value_time[l].size() != 0 &&
            comb_job_time[l].size() != 0 && comb_first_time[l].size() != 0 &&
            comb_last_time[l].size() != 0) begin
          automatic longint order = comb_order_time[l].pop_front();
          automatic longint job = comb_job_time[l].pop_front();
          automatic longint first = comb_first_time[l].pop_front();
          automatic longint last = comb_last_time[l].pop_front();
          automatic longint value = comb_value_time[l].pop_front();
          automatic longint delay = value - order;
          automatic longint bin = (delay < 0) ? 0 : delay / COMB_BIN_W;
          comb_segments++;
          comb_delay_sum += delay;
          if (comb_segments == 1 || delay < comb_delay_min) comb_delay_min = delay;
          if (delay > comb_delay_max) comb_delay_max = delay;
          comb_delay_bin[(bin < COMB_BINS) ? int'(bin) : COMB_BINS - 1]++;
          comb_part_sum[0] += job - order;
          comb_part_sum[1] += first - job;
          comb_part_sum[2] += last - first;
          comb_part_sum[3] += value - last;
        end
      end

      // Lanes waiting on a tile not yet given to the decoder
      for (int l = 0; l < LANES; l++) begin
        automatic int count = lane_count[l];
        if (count >= dtiles && count < TILES && lane_wait[count] == NONE && count > 0)
          lane_wait[count] = now;
      end

      // Decoder tiles and tile ends
      if (dtile_fire) begin
        if (dtiles < TILES) dtile[dtiles] = now;
        dtiles++;
      end
      for (int l = 0; l < LANES; l++) begin
        if (lane_tile_done[l]) begin
          automatic int tile = lane_count[l];
          if (tile < TILES) begin
            if (end_first[tile] == NONE) end_first[tile] = now;
            end_last[tile] = now;
          end
          lane_count[l] = tile + 1;
        end
      end
    end
  end

  final begin
    $display(
        "THRU_PROBE job start=%0d nnz_first=%0d nnz_last=%0d loads=%0d dtiles=%0d x_loading=%0d x_other=%0d path=%m",
        job_cycle, nnz_first, nnz_last, xloads.loads, dtiles, x_loading, x_other);
    $display("THRU_PROBE decoder active=%0d out_stall=%0d order_stall=%0d window_wait=%0d",
             dec_cycles[0], dec_cycles[1], dec_cycles[2], dec_cycles[3]);
    $display(
        "THRU_PROBE comb halts no_context=%0d ticket_full=%0d third_tile=%0d starts=%0d other=%0d no_head=%0d",
        comb_cause[0], comb_cause[1], comb_cause[2], comb_cause[3], comb_cause[4], comb_cause[5]);
    for (int l = 0; l < LANES; l++) begin
      $display("THRU_PROBE comb ticket_full lane=%0d halts=%0d", l, comb_ticket_full[l]);
    end
    $display(
        "THRU_PROBE comb contexts cycles=%0d in_use_sum=%0d in_use_max=%0d at_limit=%0d below_two=%0d waiting_sum=%0d",
        comb_cycles, comb_in_use_sum, comb_in_use_max, comb_at_limit, comb_below_two,
        comb_waiting_sum);
    $display("THRU_PROBE comb residency rows=%0d sum=%0d max=%0d bins=%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d",
             comb_rows, comb_residency_sum, comb_residency_max, comb_residency_bin[0],
             comb_residency_bin[1], comb_residency_bin[2], comb_residency_bin[3],
             comb_residency_bin[4], comb_residency_bin[5], comb_residency_bin[6],
             comb_residency_bin[7], comb_residency_bin[8], comb_residency_bin[9],
             comb_residency_bin[10], comb_residency_bin[11], comb_residency_bin[12],
             comb_residency_bin[13], comb_residency_bin[14], comb_residency_bin[15]);
    $display("THRU_PROBE comb delay segments=%0d sum=%0d min=%0d max=%0d bins=%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d",
             comb_segments, comb_delay_sum, comb_delay_min, comb_delay_max, comb_delay_bin[0],
             comb_delay_bin[1], comb_delay_bin[2], comb_delay_bin[3], comb_delay_bin[4],
             comb_delay_bin[5], comb_delay_bin[6], comb_delay_bin[7], comb_delay_bin[8],
             comb_delay_bin[9], comb_delay_bin[10], comb_delay_bin[11], comb_delay_bin[12],
             comb_delay_bin[13], comb_delay_bin[14], comb_delay_bin[15]);
    $display(
        "THRU_PROBE comb delay_parts order_to_job=%0d job_to_first=%0d first_to_last=%0d last_to_sum=%0d",
        comb_part_sum[0], comb_part_sum[1], comb_part_sum[2], comb_part_sum[3]);
    for (int t = 0; t < TILES && t < comb_tile; t++) begin
      $display(
          "THRU_PROBE comb tile=%0d halts=%0d first=%0d last=%0d end=%0d distance_sum=%0d row_low=%0d row_high=%0d wide=%0d wide_row=%0d",
          t, comb_tile_halts[t], comb_tile_first[t], comb_tile_last[t], comb_tile_end[t],
          comb_tile_distance[t], comb_tile_row_low[t], comb_tile_row_high[t], comb_tile_wide[t],
          comb_tile_wide_row[t]);
    end
    for (int t = 0; t < TILES && (t < xloads.loads || t < dtiles); t++) begin
      $display(
          "THRU_PROBE tile=%0d req=%0d write_first=%0d write_last=%0d done=%0d dtile=%0d end_first=%0d end_last=%0d lane_wait=%0d",
          t, xloads.req[t], xloads.write_first[t], xloads.write_last[t], xloads.done[t], dtile[t],
          end_first[t], end_last[t], lane_wait[t]);
    end
  end

endmodule

bind mw_spmv_top mw_thru_probe #(
    .LANES(LANES),
    .BANKS((TILE_ENTRIES > `MW_SMALL_TILE) ? 16 : 8)
) u_mw_thru_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_valid && job_ready),
    .nnz_taken     (val_valid & val_ready),
    .xload_fire    (xload_valid && xload_ready),
    .xload_done    (xload_done),
    .bank_write    (u_xbuf.g_replica[0].u_replica.fifo_pop),
    .dtile_fire    (dtile_valid && dtile_ready),
    .lane_tile_done(lane_tile_done),
    .lane_busy     (lane_busy),
    .lane_class    (lane_cycle_class),
    .dec_active     (u_decode.tile_active_reg),
    .dec_out_stall  (u_decode.out_stall),
    .dec_order_stall(u_decode.order_stall),
    .dec_window_wait(u_decode.front_run && !u_decode.step_done),

    .comb_block          (job_fmt == `MW_FMT_BLOCK),
    .comb_head_valid     (u_comb.u_order.head_valid_reg),
    .comb_tile_hold      (u_comb.u_order.tile_hold),
    .comb_go             (u_comb.u_order.go),
    .comb_finish         (u_comb.u_order.finish),
    .comb_free_count     (32'(u_comb.free_count)),
    .comb_starts_left    (32'(u_comb.u_order.starts_left)),
    .comb_window         (u_comb.u_order.window),
    .comb_ticket_room    (u_comb.ticket_room),
    .comb_in_use         (32'($countones(u_comb.ctx_alloc_reg))),
    .comb_done_waiting   (32'($countones(u_comb.ctx_done))),
    .comb_open_row       (32'(u_comb.ctx_row_reg[u_comb.u_order.open_ctx_reg])),
    .comb_oldest_valid   (u_comb.age_count_reg != 0),
    .comb_oldest_row     (32'(u_comb.ctx_row_reg[u_comb.oldest_ctx])),
    .comb_oldest_segments(u_comb.ctx_closed_reg[u_comb.oldest_ctx] ?
                          32'(u_comb.ctx_count_reg[u_comb.oldest_ctx]) : 32'(0)),
    .comb_tile_end_seen  (u_comb.tile_end_seen),
    .comb_new_rows       (u_comb.free_take),
    .comb_sent_rows      (2'($countones(u_comb.send))),
    .comb_order_fire     (order_valid && order_ready),
    .comb_order_mask     (order_mask),
    .comb_value_fire     (upd_valid & upd_ready & ~upd_tile_end),
    .comb_job_fire       (ljob_valid & ljob_ready),
    .comb_job_data       (ljob_data),
    .comb_product_first  (prod_valid & prod_ready & ~prod_tile_end & prod_first),
    .comb_product_last   (prod_valid & prod_ready & ~prod_tile_end & prod_last)
);

// x load and read port account

module mw_thru_xload_probe #(
    parameter int RD_PORTS = 8,
    parameter int BANKS = 16,
    parameter int TILES = 128,
    parameter int WINDOWS = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   job_start,
    input logic                   xload_valid,
    input logic                   xload_fire,
    input logic [`MW_XADDR_W-1:0] xload_base,
    input logic                   xload_done,
    input logic [      BANKS-1:0] bank_write,
    input logic                   dtile_fire,
    input logic                   dtile_first_col,
    input logic [   RD_PORTS-1:0] rd_beat,
    input logic [   RD_PORTS-1:0] xld_beat
);

  localparam longint NONE = -1;

  longint offer      [TILES];
  longint base       [TILES];
  longint overlap    [TILES];
  longint open_cycle [WINDOWS];
  longint beats      [WINDOWS];
  longint x_beats    [WINDOWS];
  longint port_beats [WINDOWS][RD_PORTS];
  longint job_cycle;
  longint last_beat;
  longint now;
  int     windows;
  mw_thru_pkg::load_record #(TILES) xloads = new;

  // Clear the record at the start of every job
  task automatic clear();
    for (int t = 0; t < TILES; t++) begin
      offer[t]   = NONE;
      base[t]    = NONE;
      overlap[t] = 0;
    end
    for (int w = 0; w < WINDOWS; w++) begin
      open_cycle[w] = NONE;
      beats[w]      = 0;
      x_beats[w]    = 0;
      for (int p = 0; p < RD_PORTS; p++) port_beats[w][p] = 0;
    end
    xloads.clear();
    windows   = 0;
    last_beat = NONE;
  endtask

  initial begin
    clear();
    job_cycle = NONE;
  end

  // Record loads, their overlap and the read beats of each window
  // Window 0 runs from the job start to the first decoder tile, and window
  // r + 1 from the first decoder tile of row tile r to that of the next.
  always @(posedge clk) begin
    now = $time / 2;
    if (!rst_n) begin
      clear();
    end else begin
      if (job_start) begin
        clear();
        job_cycle     = now;
        open_cycle[0] = now;
        windows       = 1;
      end
      if (dtile_fire && dtile_first_col && windows > 0 && windows < WINDOWS) begin
        open_cycle[windows] = now;
        windows++;
      end

      // Count the beats of the open window
      if (windows > 0 && rd_beat != 0) begin
        last_beat = now;
        for (int p = 0; p < RD_PORTS; p++) begin
          if (rd_beat[p]) begin
            beats[windows-1]++;
            port_beats[windows-1][p]++;
          end
          if (xld_beat[p]) x_beats[windows-1]++;
        end
      end

      // Count cycles with two loads outstanding against the later one
      if (xloads.loads - xloads.loads_done == 2 && xloads.loads - 1 < TILES)
        overlap[xloads.loads-1]++;

      // Note the offer and base of the next load, then record the cycle
      if (xloads.loads < TILES) begin
        if (xload_valid && offer[xloads.loads] == NONE) offer[xloads.loads] = now;
        if (xload_fire) base[xloads.loads] = longint'(xload_base);
      end
      xloads.record(now, xload_fire, bank_write != 0, xload_done);
    end
  end

  final begin
    $display("THRU_XLOAD job start=%0d loads=%0d windows=%0d ports=%0d last_beat=%0d path=%m",
             job_cycle, xloads.loads, windows, RD_PORTS, last_beat);
    for (int t = 0; t < TILES && t < xloads.loads; t++) begin
      $display(
          "THRU_XLOAD load=%0d base=%0d offer=%0d req=%0d write_first=%0d write_last=%0d done=%0d overlap=%0d",
          t, base[t], offer[t], xloads.req[t], xloads.write_first[t], xloads.write_last[t],
          xloads.done[t], overlap[t]);
    end
    for (int w = 0; w < windows; w++) begin
      longint busiest;
      busiest = 0;
      for (int p = 0; p < RD_PORTS; p++) if (port_beats[w][p] > busiest) busiest = port_beats[w][p];
      $display("THRU_PORTS window=%0d open=%0d beats=%0d busiest=%0d x_beats=%0d", w,
               open_cycle[w], beats[w], busiest, x_beats[w]);
    end
  end

endmodule

bind mw_spmv_top mw_thru_xload_probe #(
    .RD_PORTS(RD_PORTS),
    .BANKS   ((TILE_ENTRIES > `MW_SMALL_TILE) ? 16 : 8)
) u_mw_thru_xload_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_start      (job_valid && job_ready),
    .xload_valid    (xload_valid),
    .xload_fire     (xload_valid && xload_ready),
    .xload_base     (xload_base),
    .xload_done     (xload_done),
    .bank_write     (u_xbuf.g_replica[0].u_replica.fifo_pop),
    .dtile_fire     (dtile_valid && dtile_ready),
    .dtile_first_col(dtile_first_col),
    .rd_beat        (m_axi_rd_rvalid & m_axi_rd_rready),
    .xld_beat       (xld_valid & xld_ready)
);

// Job ends and x stall causes
module mw_thru_ends #(
    parameter int LANES = 16,
    parameter int RD_PORTS = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                job_start,
    input logic                dsc_take,
    input logic                lane_base,
    input logic                credit,
    input logic [RD_PORTS-1:0] ar_fire,
    input logic [RD_PORTS-1:0] r_fire,
    input logic                xload_fire,
    input logic                xld_beat,
    input logic                dtile_fire,
    input logic [   LANES-1:0] ljob_fire,
    input logic [   LANES-1:0] val_valid,
    input logic [   LANES-1:0] nnz_taken,
    input logic [   LANES-1:0] prod_fire,
    input logic [   LANES-1:0] upd_fire,
    input logic [   LANES-1:0] comb_fire,
    input logic                ytile_fire,
    input logic                yold_req,
    input logic                yold_rsp,
    input logic                wb_fire,
    input logic                wbd_fire,
    input logic                aw_fire,
    input logic                b_fire,
    input logic                rec_fire,
    input logic                rec_b,
    input logic                end_fire,
    input logic                irq,
    input logic                wb_open,
    input logic                wb_issue,
    input logic                wb_unmarked,
    input logic                wb_owed,
    input logic                wb_held,
    input logic                wb_no_yold,
    input logic                wb_no_room,
    input logic                wb_bank
);

  localparam longint NONE = -1;
  localparam int EVENTS = 34;
  // Name each event in the report
  function automatic string name(int e);
    case (e)
      0: return "job";
      1: return "dsc";
      2: return "lane_base";
      3: return "credit";
      4: return "ar";
      5: return "r";
      6: return "xload";
      7: return "xld_beat";
      8: return "dtile";
      9: return "ljob";
      10: return "val";
      11: return "nnz";
      12: return "prod";
      13: return "upd";
      14: return "comb";
      15: return "ytile";
      16: return "yold_req";
      17: return "yold_rsp";
      18: return "wb";
      19: return "wbd";
      20: return "aw";
      21: return "b";
      22: return "rec";
      23: return "rec_b";
      24: return "end";
      25: return "irq";
      26: return "wb_open";
      27: return "wb_issue";
      28: return "wb_unmarked";
      29: return "wb_owed";
      30: return "wb_held";
      31: return "wb_no_yold";
      32: return "wb_no_room";
      default: return "wb_bank";
    endcase
  endfunction

  longint first[EVENTS];
  longint last [EVENTS];
  longint count[EVENTS];
  longint at_nnz[EVENTS];
  logic   hit  [EVENTS];
  logic   irq_reg;
  longint now;

  // Clear the record at the start of every job
  task automatic clear();
    for (int e = 0; e < EVENTS; e++) begin
      first[e] = NONE;
      last[e]  = NONE;
      count[e] = 0;
      at_nnz[e] = 0;
    end
  endtask

  initial clear();

  // Record the first and last cycle of each event
  always @(posedge clk) begin
    now = $time / 2;
    if (!rst_n) begin
      clear();
      irq_reg = 1'b0;
    end else begin
      if (job_start) clear();
      hit = '{
          job_start, dsc_take, lane_base, credit, ar_fire != 0, r_fire != 0, xload_fire, xld_beat,
          dtile_fire, ljob_fire != 0, val_valid != 0, nnz_taken != 0, prod_fire != 0,
          upd_fire != 0, comb_fire != 0, ytile_fire, yold_req, yold_rsp, wb_fire, wbd_fire, aw_fire,
          b_fire, rec_fire, rec_b, end_fire, irq && !irq_reg, wb_open, wb_open && wb_issue,
          wb_open && !wb_issue && wb_unmarked,
          wb_open && !wb_issue && !wb_unmarked && wb_owed,
          wb_open && !wb_issue && !wb_unmarked && !wb_owed && wb_held,
          wb_open && !wb_issue && !wb_held && wb_no_yold,
          wb_open && !wb_issue && !wb_held && !wb_no_yold && wb_no_room,
          wb_open && !wb_issue && !wb_held && !wb_no_yold && !wb_no_room && wb_bank
      };
      for (int e = 0; e < EVENTS; e++) begin
        if (hit[e]) begin
          if (first[e] == NONE) first[e] = now;
          last[e] = now;
          count[e]++;
        end
      end

      // Snapshot the counts at each nonzero, to give the work left after the last
      if (nnz_taken != 0) begin
        for (int e = 0; e < EVENTS; e++) at_nnz[e] = count[e];
      end
      irq_reg = irq;
    end
  end

  final begin
    for (int e = 0; e < EVENTS; e++) begin
      $display("THRU_ENDS event=%s first=%0d last=%0d count=%0d after=%0d", name(e), first[e],
               last[e], count[e], count[e] - at_nnz[e]);
    end
  end

endmodule

// x stall causes of one lane
module mw_thru_xlane (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`MW_LCYC_W-1:0] cycle_class,
    input logic [           5:0] tag_count,
    input logic [ `MW_ROW_W-1:0] head_row,
    input logic                  req_blocked
);

  longint x_total;
  longint x_blocked;
  longint x_depth[4];
  longint x_row[int];

  initial begin
    x_total   = 0;
    x_blocked = 0;
    for (int d = 0; d < 4; d++) x_depth[d] = 0;
  end

  // Split each x stall by queue depth, request stage and row
  always @(posedge clk) begin
    if (rst_n && cycle_class == `MW_LCYC_X) begin
      x_total++;
      if (req_blocked) x_blocked++;
      if (tag_count <= 1) x_depth[0]++;
      else if (tag_count <= 4) x_depth[1]++;
      else if (tag_count <= 8) x_depth[2]++;
      else x_depth[3]++;
      if (x_row.exists(head_row)) x_row[head_row]++;
      else x_row[head_row] = 1;
    end
  end

  final begin
    automatic int     top_row = -1;
    automatic longint top = 0;
    foreach (x_row[r]) begin
      if (x_row[r] > top) begin
        top = x_row[r];
        top_row = r;
      end
    end
    $display(
        "THRU_XLANE x=%0d blocked=%0d depth1=%0d depth4=%0d depth8=%0d deeper=%0d top_row=%0d top=%0d path=%m",
        x_total, x_blocked, x_depth[0], x_depth[1], x_depth[2], x_depth[3], top_row, top);
  end

endmodule

// Bank waits of one x buffer lane queue
module mw_thru_xqueue (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] cand_valid,
    input logic [1:0] grant,
    input logic       full
);

  longint head_wait;
  longint both_wait;
  longint full_cycles;

  initial begin
    head_wait   = 0;
    both_wait   = 0;
    full_cycles = 0;
  end

  // Count cycles whose oldest request found no bank
  always @(posedge clk) begin
    if (rst_n) begin
      if (cand_valid[0] && !grant[0]) head_wait++;
      if (cand_valid[0] && (grant & cand_valid) == 0) both_wait++;
      if (full) full_cycles++;
    end
  end

  final begin
    $display("THRU_XQUEUE head_wait=%0d both_wait=%0d full=%0d path=%m", head_wait, both_wait,
             full_cycles);
  end

endmodule

bind mw_spmv_top mw_thru_ends #(
    .LANES(LANES),
    .RD_PORTS(RD_PORTS)
) u_mw_thru_ends (
    .clk       (clk),
    .rst_n     (rst_n),
    .job_start (job_valid && job_ready),
    .dsc_take  (dsc_rsp_valid && dsc_rsp_ready && dsc_rsp_last),
    .lane_base (lane_valid && lane_ready),
    .credit    (credit_valid && credit_ready),
    .ar_fire   (m_axi_rd_arvalid & m_axi_rd_arready),
    .r_fire    (m_axi_rd_rvalid & m_axi_rd_rready),
    .xload_fire(xload_valid && xload_ready),
    .xld_beat  ((xld_valid & xld_ready) != 0),
    .dtile_fire(dtile_valid && dtile_ready),
    .ljob_fire (ljob_valid & ljob_ready),
    .val_valid (val_valid),
    .nnz_taken (val_valid & val_ready),
    .prod_fire (prod_valid & prod_ready),
    .upd_fire  (upd_valid & upd_ready),
    .comb_fire (comb_valid & comb_ready),
    .ytile_fire(ytile_valid && ytile_ready),
    .yold_req  (yold_req_valid && yold_req_ready),
    .yold_rsp  (yold_rsp_valid && yold_rsp_ready),
    .wb_fire   (wb_valid && wb_ready),
    .wbd_fire  (wbd_valid && wbd_ready),
    .aw_fire   (m_axi_wr_awvalid && m_axi_wr_awready),
    .b_fire    (m_axi_wr_bvalid && m_axi_wr_bready),
    .rec_fire  (rec_valid && rec_ready),
    .rec_b     (rec_bvalid),
    .end_fire  (end_valid && end_ready),
    .irq       (irq),
    .wb_open   (u_ybuf.tile_active_reg && u_ybuf.last_col && !u_ybuf.frontier_done),
    .wb_issue  (u_ybuf.group_issue),
    .wb_unmarked(u_ybuf.frontier_reg >= u_ybuf.upto),
    .wb_owed   (u_ybuf.u_flags.probe_owed[0]),
    .wb_held   (!u_ybuf.frontier_ok_reg),
    .wb_no_yold(!u_ybuf.u_wb.beta_zero && !u_ybuf.u_wb.yfifo_valid),
    .wb_no_room(!u_ybuf.group_can),
    .wb_bank   ((u_ybuf.frontier_banks_reg & u_ybuf.write_banks) != 0)
);

bind mw_lane mw_thru_xlane u_mw_thru_xlane (
    .clk        (clk),
    .rst_n      (rst_n),
    .cycle_class(cycle_class),
    .tag_count  (6'(tag_count)),
    .head_row   (tag_head[`MW_FP_W+:`MW_ROW_W]),
    .req_blocked(req_valid_reg && !req_end_reg && tag_ready && !m_xreq_ready)
);

bind mw_xbuf_lane mw_thru_xqueue u_mw_thru_xqueue (
    .clk       (clk),
    .rst_n     (rst_n),
    .cand_valid(cand_valid),
    .grant     (grant),
    .full      (!s_xreq_ready)
);
