// Throughput probe

`include "mw_defs.vh"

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
    input logic             dec_window_wait
);

  localparam longint NONE = -1;

  longint          req       [TILES];
  longint          write_first[TILES];
  longint          write_last[TILES];
  longint          done      [TILES];
  longint          dtile     [TILES];
  longint          end_first [TILES];
  longint          end_last  [TILES];
  longint          lane_wait [TILES];
  longint          nnz_first;
  longint          nnz_last;
  longint          job_cycle;
  int              loads;
  int              loads_done;
  int              dtiles;
  int              lane_count[LANES];
  longint          now;
  longint          x_loading;
  longint          x_other;
  longint          dec_cycles[4];

  // Clear the record at the start of every job
  // Only the last job of a run is reported, and cycles are $time / 2 as in
  // mw_en_probe.
  task automatic clear();
    for (int t = 0; t < TILES; t++) begin
      req[t]         = NONE;
      write_first[t] = NONE;
      write_last[t]  = NONE;
      done[t]        = NONE;
      dtile[t]       = NONE;
      end_first[t]   = NONE;
      end_last[t]    = NONE;
      lane_wait[t]   = NONE;
    end
    for (int l = 0; l < LANES; l++) lane_count[l] = 0;
    nnz_first  = NONE;
    nnz_last   = NONE;
    loads      = 0;
    loads_done = 0;
    dtiles     = 0;
    x_loading  = 0;
    x_other    = 0;
    for (int i = 0; i < 4; i++) dec_cycles[i] = 0;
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
      if (loads_done < loads && loads_done < TILES && bank_write != 0) begin
        if (write_first[loads_done] == NONE) write_first[loads_done] = now;
        write_last[loads_done] = now;
      end
      if (xload_done) loads_done++;
      if (xload_fire) begin
        if (loads < TILES) req[loads] = now;
        loads++;
      end

      // Split the x stalls by whether a load runs
      for (int l = 0; l < LANES; l++) begin
        if (lane_busy[l] && lane_class[l*`MW_LCYC_W+:`MW_LCYC_W] == `MW_LCYC_X) begin
          if (loads_done < loads) x_loading++;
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
      if (xload_done && loads_done - 1 < TILES) done[loads_done-1] = now;
    end
  end

  final begin
    $display(
        "THRU_PROBE job start=%0d nnz_first=%0d nnz_last=%0d loads=%0d dtiles=%0d x_loading=%0d x_other=%0d path=%m",
        job_cycle, nnz_first, nnz_last, loads, dtiles, x_loading, x_other);
    $display("THRU_PROBE decoder active=%0d out_stall=%0d order_stall=%0d window_wait=%0d",
             dec_cycles[0], dec_cycles[1], dec_cycles[2], dec_cycles[3]);
    for (int t = 0; t < TILES && (t < loads || t < dtiles); t++) begin
      $display(
          "THRU_PROBE tile=%0d req=%0d write_first=%0d write_last=%0d done=%0d dtile=%0d end_first=%0d end_last=%0d lane_wait=%0d",
          t, req[t], write_first[t], write_last[t], done[t], dtile[t], end_first[t], end_last[t],
          lane_wait[t]);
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
    .dec_window_wait(u_decode.front_run && !u_decode.step_done)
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
  longint req        [TILES];
  longint base       [TILES];
  longint write_first[TILES];
  longint write_last [TILES];
  longint done       [TILES];
  longint overlap    [TILES];
  longint open_cycle [WINDOWS];
  longint beats      [WINDOWS];
  longint x_beats    [WINDOWS];
  longint port_beats [WINDOWS][RD_PORTS];
  longint job_cycle;
  longint last_beat;
  longint now;
  int     loads;
  int     loads_done;
  int     windows;

  // Clear the record at the start of every job
  task automatic clear();
    for (int t = 0; t < TILES; t++) begin
      offer[t]       = NONE;
      req[t]         = NONE;
      base[t]        = NONE;
      write_first[t] = NONE;
      write_last[t]  = NONE;
      done[t]        = NONE;
      overlap[t]     = 0;
    end
    for (int w = 0; w < WINDOWS; w++) begin
      open_cycle[w] = NONE;
      beats[w]      = 0;
      x_beats[w]    = 0;
      for (int p = 0; p < RD_PORTS; p++) port_beats[w][p] = 0;
    end
    loads      = 0;
    loads_done = 0;
    windows    = 0;
    last_beat  = NONE;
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
      if (loads - loads_done == 2 && loads - 1 < TILES) overlap[loads-1]++;
      if (loads_done < loads && loads_done < TILES && bank_write != 0) begin
        if (write_first[loads_done] == NONE) write_first[loads_done] = now;
        write_last[loads_done] = now;
      end
      if (xload_done) begin
        if (loads_done < TILES) done[loads_done] = now;
        loads_done++;
      end
      if (xload_valid && loads < TILES && offer[loads] == NONE) offer[loads] = now;
      if (xload_fire) begin
        if (loads < TILES) begin
          req[loads]  = now;
          base[loads] = longint'(xload_base);
        end
        loads++;
      end
    end
  end

  final begin
    $display("THRU_XLOAD job start=%0d loads=%0d windows=%0d ports=%0d last_beat=%0d path=%m",
             job_cycle, loads, windows, RD_PORTS, last_beat);
    for (int t = 0; t < TILES && t < loads; t++) begin
      $display(
          "THRU_XLOAD load=%0d base=%0d offer=%0d req=%0d write_first=%0d write_last=%0d done=%0d overlap=%0d",
          t, base[t], offer[t], req[t], write_first[t], write_last[t], done[t], overlap[t]);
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
