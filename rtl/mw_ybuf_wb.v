// y buffer writeback

`include "mw_defs.vh"

module mw_ybuf_wb #(
    parameter WB_ROWS = 4,
    parameter YOLD_DEPTH = 64,
    parameter STAGE_DEPTH = 32
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        run,
    input  wire                        abort,
    input  wire                        job_prec,
    input  wire [        `MW_FP_W-1:0] job_alpha,
    input  wire [        `MW_FP_W-1:0] job_beta,
    // row tile
    input  wire                        tile_start,
    input  wire [  `MW_AXI_ADDR_W-1:0] tile_addr,
    input  wire [       `MW_ROW_W-1:0] tile_rows,
    input  wire                        tile_last_job,
    // row groups read from the banks
    input  wire                        hold,
    output wire                        group_can,
    input  wire                        group_issue,
    input  wire [       `MW_ROW_W-1:0] group_row,
    input  wire [         WB_ROWS-1:0] group_mask,
    input  wire [WB_ROWS*`MW_FP_W-1:0] sum_data,
    // y_old
    output reg                         m_yold_req_valid,
    input  wire                        m_yold_req_ready,
    output reg  [  `MW_AXI_ADDR_W-1:0] m_yold_req_addr,
    output reg  [                 3:0] m_yold_req_beats,
    input  wire                        s_yold_rsp_valid,
    output wire                        s_yold_rsp_ready,
    input  wire [  `MW_AXI_DATA_W-1:0] s_yold_rsp_data,
    input  wire                        s_yold_rsp_err,
    // write bursts
    output wire                        m_wb_valid,
    input  wire                        m_wb_ready,
    output wire [  `MW_AXI_ADDR_W-1:0] m_wb_addr,
    output wire [                 2:0] m_wb_len,
    output wire                        m_wb_last_of_job,
    output wire                        m_wbd_valid,
    input  wire                        m_wbd_ready,
    output wire [  `MW_AXI_DATA_W-1:0] m_wbd_data,
    output wire [  `MW_AXI_STRB_W-1:0] m_wbd_strb,
    output wire                        m_wbd_last,
    output reg                         m_ytile_issued,
    output wire                        idle
);

  localparam FP_W = `MW_FP_W;
  localparam AW = `MW_AXI_ADDR_W;
  localparam DW = `MW_AXI_DATA_W;
  localparam SW = `MW_AXI_STRB_W;
  localparam ROW_W = `MW_ROW_W;
  localparam SCALE_LAT = `MW_FP_MUL_LAT + `MW_FP_ADD_LAT;
  localparam SUM_AGE = 3;
  localparam YCOUNT_W = $clog2(YOLD_DEPTH + 1);
  localparam STAGE_W = DW + SW + 1;
  localparam SCOUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam DESC_W = AW + 3 + 2;
  localparam DESC_DEPTH = STAGE_DEPTH;
  localparam DCOUNT_W = $clog2(DESC_DEPTH + 1);
  localparam SLOT_W = 3;
  localparam GROUP_W = $clog2(WB_ROWS);
  localparam PART_W = SLOT_W - GROUP_W;
  localparam CTRL_W = WB_ROWS + PART_W + 2;
  localparam [FP_W-1:0] NEG_ZERO_B64 = 64'h8000_0000_0000_0000;
  localparam [FP_W-1:0] NEG_ZERO_B32 = 64'h0000_0000_8000_0000;
  localparam [ROW_W-1:0] GROUP_ROWS = WB_ROWS;

  integer j;

  wire is_b32 = (job_prec == `MW_PREC_B32);
  wire [1:0] elem_shift = is_b32 ? 2'd2 : 2'd3;

  // Skip y_old when beta is a zero of either sign
  wire beta_zero = is_b32 ? (job_beta[30:0] == 31'h0) : (job_beta[62:0] == 63'h0);
  wire [FP_W-1:0] neg_zero = is_b32 ? NEG_ZERO_B32 : NEG_ZERO_B64;

  // Chunk of rows up to the next 256-byte boundary, and its beats
  /* verilator lint_off UNUSEDSIGNAL */
  function [ROW_W+3:0] chunk_of;
    input [AW-1:0] addr;
    input [ROW_W-1:0] left;
    input b32;
    reg [8:0] room_bytes;
    reg [ROW_W-1:0] room_rows;
    reg [ROW_W-1:0] rows;
    reg [ROW_W-1:0] beats;
    begin
      room_bytes = 9'd256 - {1'b0, addr[7:0]};
      room_rows = b32 ? {{(ROW_W - 7) {1'b0}}, room_bytes[8:2]} :
          {{(ROW_W - 6) {1'b0}}, room_bytes[8:3]};
      rows = (room_rows < left) ? room_rows : left;
      beats = b32 ? ((rows + 7) >> 3) : ((rows + 3) >> 2);
      chunk_of = {beats[3:0], rows};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Start a cycle after the tile is taken, once its registers hold it
  reg start_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      start_reg <= 1'b0;
    end else begin
      start_reg <= tile_start;
    end
  end

  // y_old request state
  reg  [   ROW_W-1:0] yreq_row_reg;
  reg  [      AW-1:0] yreq_addr_reg;
  reg                 yreq_active_reg;
  reg  [YCOUNT_W-1:0] yold_reserved_reg;
  wire [   ROW_W-1:0] yreq_left;
  wire [   ROW_W+3:0] yreq_chunk;
  wire [         3:0] yreq_beats;
  wire [   ROW_W-1:0] yreq_rows;
  wire                yreq_fire;
  wire                yreq_load;
  wire                yold_pop;

  assign yreq_left = tile_rows - yreq_row_reg;
  assign yreq_chunk = chunk_of(yreq_addr_reg, yreq_left, is_b32);
  assign yreq_beats = yreq_chunk[ROW_W+3:ROW_W];
  assign yreq_rows = yreq_chunk[ROW_W-1:0];
  assign yreq_fire = m_yold_req_valid && m_yold_req_ready;

  // Reserve FIFO room for every beat before asking
  assign yreq_load = run && !abort && yreq_active_reg && (!m_yold_req_valid || m_yold_req_ready) &&
      ({{(YCOUNT_W - 4) {1'b0}}, yreq_beats} <= YOLD_DEPTH - yold_reserved_reg);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      m_yold_req_valid <= 1'b0;
      yreq_active_reg  <= 1'b0;
      yreq_row_reg     <= {ROW_W{1'b0}};
    end else begin
      if (start_reg) begin
        yreq_active_reg <= !beta_zero;
        yreq_row_reg    <= {ROW_W{1'b0}};
      end else if (yreq_load) begin
        yreq_row_reg <= yreq_row_reg + yreq_rows;
        if (yreq_rows == yreq_left) begin
          yreq_active_reg <= 1'b0;
        end
      end
      if (yreq_load) begin
        m_yold_req_valid <= 1'b1;
      end else if (yreq_fire) begin
        m_yold_req_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (yreq_load) begin
      m_yold_req_addr  <= yreq_addr_reg;
      m_yold_req_beats <= yreq_beats;
    end
  end

  // Step the request address chunk by chunk
  // The address is reset because its chunk size enters the request load.
  always @(posedge clk) begin
    if (!rst_n) begin
      yreq_addr_reg <= {AW{1'b0}};
    end else if (start_reg) begin
      yreq_addr_reg <= tile_addr;
    end else if (yreq_load) begin
      yreq_addr_reg <= yreq_addr_reg + ({{(AW - ROW_W) {1'b0}}, yreq_rows} << elem_shift);
    end
  end

  // Count beats reserved in the FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      yold_reserved_reg <= {YCOUNT_W{1'b0}};
    end else begin
      yold_reserved_reg <= abort ? {YCOUNT_W{1'b0}} : yold_reserved_reg +
          (yreq_load ? {{(YCOUNT_W - 4) {1'b0}}, yreq_beats} : {YCOUNT_W{1'b0}}) -
          {{(YCOUNT_W - 1) {1'b0}}, yold_pop};
    end
  end

  // y_old beats
  wire                yfifo_s_ready;
  wire                yfifo_valid;
  wire [      DW-1:0] yfifo_data;
  wire [YCOUNT_W-1:0] yfifo_count;

  mw_fifo #(
      .WIDTH(DW),
      .DEPTH(YOLD_DEPTH)
  ) u_yold_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_yold_rsp_valid && !abort),
      .s_ready(yfifo_s_ready),
      .s_data (s_yold_rsp_data),
      .m_valid(yfifo_valid),
      .m_ready(yold_pop),
      .m_data (yfifo_data),
      .count  (yfifo_count),
      .flush  (abort)
  );

  // Drop responses of an aborted job
  assign s_yold_rsp_ready = run && (abort || yfifo_s_ready);

  // Group geometry
  reg [AW-1:0] group_addr_reg;

  // Step the group address with the frontier
  // The address is reset because its beat end pops the y_old FIFO.
  always @(posedge clk) begin
    if (!rst_n) begin
      group_addr_reg <= {AW{1'b0}};
    end else if (start_reg) begin
      group_addr_reg <= tile_addr;
    end else if (group_issue) begin
      group_addr_reg <= group_addr_reg + ({{(AW - ROW_W) {1'b0}}, GROUP_ROWS} << elem_shift);
    end
  end

  wire [         7:0] group_next_addr = group_addr_reg[7:0] + (GROUP_ROWS[7:0] << elem_shift);
  wire [   ROW_W-1:0] group_next_row = group_row + GROUP_ROWS;
  wire                group_tile_end = (group_next_row >= tile_rows);
  wire                group_chunk_start = (group_row == 0) || (group_addr_reg[7:0] == 8'h00);
  wire                group_chunk_end = group_tile_end || (group_next_addr[7:0] == 8'h00);
  wire                group_beat_end = group_tile_end || (group_next_addr[4:0] == 5'h00);
  // The low slot bits are zero and watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SLOT_W-1:0] group_slot = is_b32 ? group_addr_reg[4:2] : {1'b0, group_addr_reg[4:3]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  PART_W-1:0] group_part = group_slot[SLOT_W-1:GROUP_W];
  wire [   ROW_W-1:0] group_left = tile_rows - group_row;
  // A burst of eight beats has length 7, so the top bit of the count is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   ROW_W+3:0] group_chunk = chunk_of(group_addr_reg, group_left, is_b32);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         2:0] group_len = group_chunk[ROW_W+2:ROW_W] - 3'd1;
  wire                group_last_tile = (group_chunk[ROW_W-1:0] == group_left);

  // Staging and burst queues
  // Staging room is reserved at issue, so s_ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire                stage_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                stage_push;
  wire [ STAGE_W-1:0] stage_in;
  wire                stage_valid;
  wire                stage_pop;
  wire [ STAGE_W-1:0] stage_out;
  wire [SCOUNT_W-1:0] stage_count;
  wire                stage_flush;
  wire                desc_s_ready;
  wire                desc_push;
  wire                desc_valid;
  wire                desc_pop;
  wire [  DESC_W-1:0] desc_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DCOUNT_W-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [SCOUNT_W-1:0] inflight_reg;
  reg  [SCOUNT_W-1:0] complete_reg;
  reg  [SCOUNT_W-1:0] released_reg;
  reg                 yold_err_reg;

  // Issue only with room for the result beat and the y_old it needs
  assign group_can = run && !abort && !hold && !yold_err_reg && desc_s_ready &&
      ({1'b0, stage_count} + {1'b0, inflight_reg} < STAGE_DEPTH) &&
      (beta_zero || yfifo_valid);

  assign yold_pop = group_issue && group_beat_end && !beta_zero;
  assign desc_push = group_issue && group_chunk_start;

  // Stop issue at a failed y_old beat, which is in the FIFO a cycle later at the earliest
  // The flag is kept apart from the beats, so the FIFO stays 256 bits wide and
  // needs no fifth macro column for one bit.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      yold_err_reg <= 1'b0;
    end else if (s_yold_rsp_valid && s_yold_rsp_ready && s_yold_rsp_err) begin
      yold_err_reg <= 1'b1;
    end
  end

  // Pick this group's y_old rows
  // A row tile starts on a 32-byte boundary and its groups are WB_ROWS rows
  // apart, so a group fills an aligned part of WB_ROWS elements of its beat and
  // row j always takes element j of that part. Only the part is selected.
  reg [WB_ROWS*FP_W-1:0] group_yold;
  reg [   SLOT_W-1:0] position;

  always @* begin
    for (j = 0; j < WB_ROWS; j = j + 1) begin
      position = {group_part, j[GROUP_W-1:0]};
      if (is_b32) begin
        group_yold[j*FP_W+:FP_W] = {32'h0, yfifo_data[position*32+:32]};
      end else begin
        group_yold[j*FP_W+:FP_W] = yfifo_data[position[1:0]*FP_W+:FP_W];
      end
    end
  end

  // Carry group control to the sums
  reg     [      CTRL_W-1:0] ctrl_reg       [1:SUM_AGE];
  reg     [       SUM_AGE:1] ctrl_valid_reg;
  reg     [WB_ROWS*FP_W-1:0] yold_reg       [1:SUM_AGE];
  integer                    a;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      ctrl_valid_reg <= {SUM_AGE{1'b0}};
    end else begin
      ctrl_valid_reg <= {ctrl_valid_reg[SUM_AGE-1:1], group_issue};
    end
  end

  // Reset the group control, whose mask starts the multipliers and whose beat
  // end pushes the staging FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      for (a = 1; a <= SUM_AGE; a = a + 1) begin
        ctrl_reg[a] <= {CTRL_W{1'b0}};
      end
    end else begin
      if (group_issue) begin
        ctrl_reg[1] <= {group_mask, group_part, group_beat_end, group_chunk_end};
      end
      for (a = 2; a <= SUM_AGE; a = a + 1) begin
        if (ctrl_valid_reg[a-1]) begin
          ctrl_reg[a] <= ctrl_reg[a-1];
        end
      end
    end
  end

  // Carry y_old only when beta needs it
  always @(posedge clk) begin
    if (group_issue && !beta_zero) begin
      yold_reg[1] <= group_yold;
    end
    for (a = 2; a <= SUM_AGE; a = a + 1) begin
      if (ctrl_valid_reg[a-1] && !beta_zero) begin
        yold_reg[a] <= yold_reg[a-1];
      end
    end
  end

  // Scale each row
  wire                    sum_valid = ctrl_valid_reg[SUM_AGE];
  wire [     WB_ROWS-1:0] mask_now = ctrl_reg[SUM_AGE][CTRL_W-1:PART_W+2];
  wire [     WB_ROWS-1:0] scaled_valid;
  wire [WB_ROWS*FP_W-1:0] scaled_data;
  // Product and sum valids track the scaled valid, so only that one is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     WB_ROWS-1:0] old_valid;
  wire [     WB_ROWS-1:0] result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WB_ROWS*FP_W-1:0] old_data;
  wire [WB_ROWS*FP_W-1:0] result_data;

  genvar g;
  generate
    for (g = 0; g < WB_ROWS; g = g + 1) begin : g_row
      mw_fp_mul u_mul_alpha (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (sum_valid && mask_now[g]),
          .prec     (job_prec),
          .a        (job_alpha),
          .b        (sum_data[g*FP_W+:FP_W]),
          .out_valid(scaled_valid[g]),
          .out_data (scaled_data[g*FP_W+:FP_W])
      );

      mw_fp_mul u_mul_beta (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (sum_valid && mask_now[g] && !beta_zero),
          .prec     (job_prec),
          .a        (job_beta),
          .b        (yold_reg[SUM_AGE][g*FP_W+:FP_W]),
          .out_valid(old_valid[g]),
          .out_data (old_data[g*FP_W+:FP_W])
      );

      // Adding -0 returns the product exactly, which gives alpha * S when beta is zero
      mw_fp_add u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (scaled_valid[g]),
          .prec     (job_prec),
          .a        (scaled_data[g*FP_W+:FP_W]),
          .b        (beta_zero ? neg_zero : old_data[g*FP_W+:FP_W]),
          .out_valid(result_valid[g]),
          .out_data (result_data[g*FP_W+:FP_W])
      );
    end
  endgenerate

  // Delay group control through the scaling
  reg [ CTRL_W-1:0] scale_ctrl_reg  [1:SCALE_LAT];
  reg [SCALE_LAT:1] scale_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      scale_valid_reg <= {SCALE_LAT{1'b0}};
    end else begin
      scale_valid_reg <= {scale_valid_reg[SCALE_LAT-1:1], sum_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (a = 1; a <= SCALE_LAT; a = a + 1) begin
        scale_ctrl_reg[a] <= {CTRL_W{1'b0}};
      end
    end else begin
      if (sum_valid) begin
        scale_ctrl_reg[1] <= ctrl_reg[SUM_AGE];
      end
      for (a = 2; a <= SCALE_LAT; a = a + 1) begin
        if (scale_valid_reg[a-1]) begin
          scale_ctrl_reg[a] <= scale_ctrl_reg[a-1];
        end
      end
    end
  end

  wire               done_valid = scale_valid_reg[SCALE_LAT];
  wire [ CTRL_W-1:0] done_ctrl = scale_ctrl_reg[SCALE_LAT];
  wire [WB_ROWS-1:0] done_mask = done_ctrl[CTRL_W-1:PART_W+2];
  wire [ PART_W-1:0] done_part = done_ctrl[PART_W+1:2];
  wire               done_beat_end = done_ctrl[1];
  wire               done_chunk_end = done_ctrl[0];

  // Assemble beats
  reg  [     DW-1:0] beat_data_reg;
  reg  [     SW-1:0] beat_strb_reg;
  reg  [     DW-1:0] beat_data;
  reg  [     SW-1:0] beat_strb;
  reg  [ SLOT_W-1:0] place;

  always @* begin
    beat_data = beat_data_reg;
    beat_strb = beat_strb_reg;
    for (j = 0; j < WB_ROWS; j = j + 1) begin
      place = {done_part, j[GROUP_W-1:0]};
      if (done_mask[j]) begin
        if (is_b32) begin
          beat_data[place*32+:32] = result_data[j*FP_W+:32];
          beat_strb[place*4+:4]   = 4'hF;
        end else begin
          beat_data[place[1:0]*FP_W+:FP_W] = result_data[j*FP_W+:FP_W];
          beat_strb[place[1:0]*8+:8]       = 8'hFF;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort || (done_valid && done_beat_end)) begin
      beat_strb_reg <= {SW{1'b0}};
    end else if (done_valid) begin
      beat_strb_reg <= beat_strb;
    end
  end

  always @(posedge clk) begin
    if (done_valid) begin
      beat_data_reg <= done_beat_end ? {DW{1'b0}} : beat_data;
    end
  end

  assign stage_push = done_valid && done_beat_end;
  assign stage_in = {done_chunk_end, beat_strb, beat_data};
  assign stage_flush = abort && (released_reg == 0);

  mw_fifo #(
      .WIDTH(STAGE_W),
      .DEPTH(STAGE_DEPTH)
  ) u_stage_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(stage_push),
      .s_ready(stage_s_ready),
      .s_data (stage_in),
      .m_valid(stage_valid),
      .m_ready(stage_pop),
      .m_data (stage_out),
      .count  (stage_count),
      .flush  (stage_flush)
  );

  // Keep the burst length known while no burst waits, because the released
  // beat count adds it before the AW handshake masks it
  mw_fifo #(
      .WIDTH      (DESC_W),
      .DEPTH      (DESC_DEPTH),
      .KNOWN_EMPTY(1)
  ) u_desc_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(desc_push),
      .s_ready(desc_s_ready),
      .s_data ({tile_last_job && group_last_tile, group_last_tile, group_len, group_addr_reg}),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data (desc_out),
      .count  (desc_count),
      .flush  (abort)
  );

  // Count beats and bursts between the queues
  wire burst_fire = m_wb_valid && m_wb_ready;
  wire beat_fire = m_wbd_valid && m_wbd_ready;
  wire chunk_done = done_valid && done_chunk_end;
  wire [SCOUNT_W-1:0] burst_beats = {{(SCOUNT_W - 3) {1'b0}}, desc_out[AW+2:AW]} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg   <= {SCOUNT_W{1'b0}};
      complete_reg   <= {SCOUNT_W{1'b0}};
      released_reg   <= {SCOUNT_W{1'b0}};
      m_ytile_issued <= 1'b0;
    end else begin
      m_ytile_issued <= burst_fire && desc_out[AW+3];
      inflight_reg <= abort ? {SCOUNT_W{1'b0}} : inflight_reg +
          {{(SCOUNT_W - 1) {1'b0}}, group_issue && group_beat_end} -
          {{(SCOUNT_W - 1) {1'b0}}, stage_push};
      complete_reg <= abort ? {SCOUNT_W{1'b0}} : complete_reg +
          {{(SCOUNT_W - 1) {1'b0}}, chunk_done} - {{(SCOUNT_W - 1) {1'b0}}, burst_fire};
      released_reg <= released_reg + (burst_fire ? burst_beats : {SCOUNT_W{1'b0}}) -
          {{(SCOUNT_W - 1) {1'b0}}, beat_fire};
    end
  end

  // Offer a burst once all of its beats are staged, and none after an uncorrectable read
  assign m_wb_valid = run && !abort && !hold && desc_valid && (complete_reg != 0);
  assign m_wb_addr = desc_out[AW-1:0];
  assign m_wb_len = desc_out[AW+2:AW];
  assign m_wb_last_of_job = desc_out[AW+4];
  assign desc_pop = burst_fire;

  assign m_wbd_valid = run && stage_valid && (released_reg != 0);
  assign m_wbd_data = stage_out[DW-1:0];
  assign m_wbd_strb = stage_out[DW+SW-1:DW];
  assign m_wbd_last = stage_out[STAGE_W-1];
  assign stage_pop = beat_fire;

  assign idle = !m_yold_req_valid && !yreq_active_reg && 
      (yfifo_count == 0) && (ctrl_valid_reg == 0) && (scale_valid_reg == 0) &&
      (stage_count == 0) && !desc_valid && (released_reg == 0);

endmodule
