// Multiply lane

`include "mw_defs.vh"

module mw_lane (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_ljob_valid,
    output wire                   s_ljob_ready,
    input  wire [ `MW_LJOB_W-1:0] s_ljob_data,
    input  wire                   s_val_valid,
    output wire                   s_val_ready,
    input  wire [   `MW_FP_W-1:0] s_val_data,
    input  wire                   s_idx_valid,
    output wire                   s_idx_ready,
    input  wire [  `MW_COL_W-1:0] s_idx_data,
    output wire                   m_xreq_valid,
    input  wire                   m_xreq_ready,
    output wire [`MW_XADDR_W-1:0] m_xreq_addr,
    input  wire                   s_xrsp_valid,
    output wire                   s_xrsp_ready,
    input  wire [   `MW_FP_W-1:0] s_xrsp_data,
    output wire                   m_prod_valid,
    input  wire                   m_prod_ready,
    output wire [   `MW_FP_W-1:0] m_prod_data,
    output wire [  `MW_ROW_W-1:0] m_prod_row,
    output wire                   m_prod_first,
    output wire                   m_prod_last,
    output wire                   m_prod_tile_end,
    output wire                   m_tile_checked,
    output wire                   m_tile_done,
    output wire                   m_fire,
    output wire                   m_err,
    output wire [ `MW_LCYC_W-1:0] m_cycle_class,
    input  wire                   job_prec,
    /* verilator lint_off SYMRSVDWORD */
    input  wire                   abort,
    /* verilator lint_on SYMRSVDWORD */
    output wire                   idle
);

  localparam FP_W = `MW_FP_W;
  localparam ROW_W = `MW_ROW_W;
  localparam LEN_W = `MW_LEN_W;
  localparam COL_W = `MW_COL_W;
  localparam XADDR_W = `MW_XADDR_W;
  localparam MUL_LAT = `MW_FP_MUL_LAT;
  localparam TAG_DEPTH = 32;
  localparam TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam OUT_DEPTH = MUL_LAT + 2;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Tag and product word fields
  localparam TAG_VALUE = 0;
  localparam TAG_ROW = FP_W;
  localparam TAG_FIRST = TAG_ROW + ROW_W;
  localparam TAG_LAST = TAG_FIRST + 1;
  localparam TAG_END = TAG_LAST + 1;
  localparam TAG_W = TAG_END + 1;

  localparam [OUT_COUNT_W-1:0] OUT_DEPTH_C = OUT_DEPTH[OUT_COUNT_W-1:0];

  wire running = rst_n && !abort;

  // Current job
  reg job_valid_reg;
  reg job_end_reg;
  reg [LEN_W-1:0] job_left_reg;
  reg [ROW_W-1:0] job_row_reg;
  reg job_first_reg;
  reg job_seg_last_reg;
  reg [LEN_W-1:0] job_width_reg;
  reg [XADDR_W-1:0] job_xbase_reg;

  // Picked nonzero
  reg pick_valid_reg;
  reg pick_end_reg;
  reg [FP_W-1:0] pick_value_reg;
  reg [COL_W-1:0] pick_index_reg;
  reg [ROW_W-1:0] pick_row_reg;
  reg pick_first_reg;
  reg pick_last_reg;
  reg [LEN_W-1:0] pick_width_reg;
  reg [XADDR_W-1:0] pick_xbase_reg;

  // x request
  reg req_valid_reg;
  reg req_end_reg;
  reg [XADDR_W-1:0] req_addr_reg;
  reg [FP_W-1:0] req_value_reg;
  reg [ROW_W-1:0] req_row_reg;
  reg req_first_reg;
  reg req_last_reg;

  reg err_reg;
  reg err_pulse_reg;
  reg tile_checked_reg;
  reg tile_done_reg;
  reg fire_reg;
  reg [OUT_COUNT_W-1:0] reserved_reg;

  wire tag_ready;
  wire tag_valid;
  wire [TAG_W-1:0] tag_head;
  wire [TAG_COUNT_W-1:0] tag_count;
  wire issue;
  wire [FP_W-1:0] mul_data;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_ready;
  wire [OUT_COUNT_W-1:0] out_count;
  wire mul_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request stage handshake
  wire req_done = req_valid_reg && tag_ready && (req_end_reg || m_xreq_ready);
  wire req_free = !req_valid_reg || req_done;

  // Column check on the picked nonzero
  wire [LEN_W-1:0] pick_index_short = pick_index_reg[LEN_W-1:0];
  wire pick_in_range = !pick_index_reg[COL_W-1] && (pick_index_short < pick_width_reg);
  wire pick_move = running && pick_valid_reg && req_free;
  wire pick_request = pick_move && (pick_end_reg || (pick_in_range && !err_reg));
  wire pick_fault = pick_move && !pick_end_reg && !pick_in_range && !err_reg;
  wire pick_free = !pick_valid_reg || (running && req_free);

  // Take a nonzero or the tile end of the current job
  wire                   take_nonzero = running && !err_reg && job_valid_reg && !job_end_reg &&
      s_val_valid && s_idx_valid && pick_free;
  wire take_end = running && job_valid_reg && job_end_reg && pick_free;
  wire job_finish = take_end || (take_nonzero && (job_left_reg == {{(LEN_W - 1) {1'b0}}, 1'b1}));
  wire job_load = s_ljob_valid && s_ljob_ready;

  assign s_ljob_ready = running && (!job_valid_reg || job_finish);
  assign s_val_ready  = take_nonzero;
  assign s_idx_ready  = take_nonzero;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      job_valid_reg <= 1'b0;
    end else if (job_load) begin
      job_valid_reg <= 1'b1;
    end else if (job_finish) begin
      job_valid_reg <= 1'b0;
    end
  end

  // Reset the tile end flag and the count, which decide the job handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      job_end_reg  <= 1'b0;
      job_left_reg <= {LEN_W{1'b0}};
    end else if (job_load) begin
      job_end_reg  <= s_ljob_data[`MW_LJOB_TILE_END];
      job_left_reg <= s_ljob_data[`MW_LJOB_LEN];
    end else if (take_nonzero) begin
      job_left_reg <= job_left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (job_load) begin
      job_row_reg <= s_ljob_data[`MW_LJOB_ROW];
      job_first_reg <= s_ljob_data[`MW_LJOB_SEG_FIRST];
      job_seg_last_reg <= s_ljob_data[`MW_LJOB_SEG_LAST];
      job_width_reg <= s_ljob_data[`MW_LJOB_WIDTH];
      job_xbase_reg <= s_ljob_data[`MW_LJOB_XBASE];
    end else if (take_nonzero) begin
      job_first_reg <= 1'b0;
    end
  end

  // Pick stage
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      pick_valid_reg <= 1'b0;
    end else if (pick_free) begin
      pick_valid_reg <= take_nonzero || take_end;
    end
  end

  // Reset the column check operands and the end flag, which set the error state
  always @(posedge clk) begin
    if (!rst_n) begin
      pick_index_reg <= {COL_W{1'b0}};
      pick_end_reg   <= 1'b0;
      pick_width_reg <= {LEN_W{1'b0}};
    end else begin
      if (take_nonzero) begin
        pick_index_reg <= s_idx_data;
      end
      if (take_nonzero || take_end) begin
        pick_end_reg   <= take_end;
        pick_width_reg <= job_width_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (take_nonzero) begin
      pick_value_reg <= s_val_data;
    end
    if (take_nonzero || take_end) begin
      pick_row_reg   <= job_row_reg;
      pick_first_reg <= job_first_reg;
      pick_last_reg  <= job_seg_last_reg && (job_left_reg == {{(LEN_W - 1) {1'b0}}, 1'b1});
      pick_xbase_reg <= job_xbase_reg;
    end
  end

  // Request stage
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      req_valid_reg <= 1'b0;
    end else if (req_free) begin
      req_valid_reg <= pick_request;
    end
  end

  // Reset the end flag, which gates the x request
  always @(posedge clk) begin
    if (!rst_n) begin
      req_end_reg <= 1'b0;
    end else if (pick_request && req_free) begin
      req_end_reg <= pick_end_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_request && req_free && !pick_end_reg) begin
      req_addr_reg  <= pick_xbase_reg + pick_index_short;
      req_value_reg <= pick_value_reg;
    end
    if (pick_request && req_free) begin
      req_row_reg   <= pick_row_reg;
      req_first_reg <= pick_first_reg;
      req_last_reg  <= pick_last_reg;
    end
  end

  assign m_xreq_valid = req_valid_reg && !req_end_reg && tag_ready;
  assign m_xreq_addr  = req_addr_reg;

  // Stop issuing after a column fault
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      err_reg <= 1'b0;
      err_pulse_reg <= 1'b0;
    end else begin
      err_pulse_reg <= pick_fault;
      if (pick_fault) err_reg <= 1'b1;
    end
  end

  assign m_err = err_pulse_reg;

  // In-flight values and tags, in request order
  mw_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_done),
      .s_ready(tag_ready),
      .s_data ({req_end_reg, req_last_reg, req_first_reg, req_row_reg, req_value_reg}),
      .m_valid(tag_valid),
      .m_ready(issue),
      .m_data (tag_head),
      .count  (tag_count),
      .flush  (abort)
  );

  // Multiply once x returns and the output has room
  wire head_end = tag_head[TAG_END];
  wire room = (reserved_reg != OUT_DEPTH_C);
  wire issue_nonzero = running && tag_valid && !head_end && s_xrsp_valid && room;
  wire issue_end = running && tag_valid && head_end && room;
  wire out_push;
  wire out_pop = m_prod_valid && m_prod_ready;

  assign issue = issue_nonzero || issue_end;

  // Drop returns in abort so that the x buffer can drain
  assign s_xrsp_ready = rst_n && (abort || (tag_valid && !head_end && room));

  mw_fp_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_nonzero),
      .prec     (job_prec),
      .a        (tag_head[TAG_VALUE+:FP_W]),
      .b        (s_xrsp_data),
      .out_valid(mul_valid),
      .out_data (mul_data)
  );

  // Carry the tags alongside the multiplier
  reg [MUL_LAT-1:0] delay_valid_reg;
  reg [MUL_LAT-1:0] delay_keep_reg;
  reg [MUL_LAT-1:0] delay_end_reg;
  reg [MUL_LAT-1:0] delay_first_reg;
  reg [MUL_LAT-1:0] delay_last_reg;
  reg [MUL_LAT*ROW_W-1:0] delay_row_reg;
  integer stage;

  // Let an abort drop the results in flight but not their valids, so that the
  // lane stays busy until the multiplier is empty
  always @(posedge clk) begin
    if (!rst_n) begin
      delay_valid_reg <= {MUL_LAT{1'b0}};
      delay_keep_reg  <= {MUL_LAT{1'b0}};
    end else begin
      delay_valid_reg <= {delay_valid_reg[MUL_LAT-2:0], issue};
      delay_keep_reg  <= abort ? {MUL_LAT{1'b0}} : {delay_keep_reg[MUL_LAT-2:0], issue};
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      delay_end_reg[0] <= head_end;
      delay_first_reg[0] <= tag_head[TAG_FIRST];
      delay_last_reg[0] <= tag_head[TAG_LAST];
      delay_row_reg[ROW_W-1:0] <= tag_head[TAG_ROW+:ROW_W];
    end
    for (stage = 1; stage < MUL_LAT; stage = stage + 1) begin
      if (delay_valid_reg[stage-1]) begin
        delay_end_reg[stage] <= delay_end_reg[stage-1];
        delay_first_reg[stage] <= delay_first_reg[stage-1];
        delay_last_reg[stage] <= delay_last_reg[stage-1];
        delay_row_reg[stage*ROW_W+:ROW_W] <= delay_row_reg[(stage-1)*ROW_W+:ROW_W];
      end
    end
  end

  assign out_push = delay_valid_reg[MUL_LAT-1] && delay_keep_reg[MUL_LAT-1];

  // Count output room held by the multiplier and the product queue
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      reserved_reg <= {OUT_COUNT_W{1'b0}};
    end else if (issue && !out_pop) begin
      reserved_reg <= reserved_reg + 1'b1;
    end else if (out_pop && !issue) begin
      reserved_reg <= reserved_reg - 1'b1;
    end
  end

  mw_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(out_push),
      .s_ready(out_ready),
      .s_data({
        delay_end_reg[MUL_LAT-1],
        delay_last_reg[MUL_LAT-1],
        delay_first_reg[MUL_LAT-1],
        delay_row_reg[(MUL_LAT-1)*ROW_W+:ROW_W],
        delay_end_reg[MUL_LAT-1] ? {FP_W{1'b0}} : mul_data
      }),
      .m_valid(m_prod_valid),
      .m_ready(m_prod_ready),
      .m_data({m_prod_tile_end, m_prod_last, m_prod_first, m_prod_row, m_prod_data}),
      .count(out_count),
      .flush(abort)
  );

  // Progress pulses
  // A tile end is reported twice. The pulse at the column check gives the
  // sequencer the tile of a column fault, because tile ends still waiting for
  // x in the tag FIFO have not issued yet. The pulse at issue frees x.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      tile_checked_reg <= 1'b0;
      tile_done_reg <= 1'b0;
      fire_reg <= 1'b0;
    end else begin
      tile_checked_reg <= pick_move && pick_end_reg;
      tile_done_reg <= issue_end;
      fire_reg <= out_pop && !m_prod_tile_end;
    end
  end

  assign m_tile_checked = tile_checked_reg;
  assign m_tile_done = tile_done_reg;
  assign m_fire = fire_reg;

  // Classify the cycle at the issue point
  // The class is registered once here, so it reaches the counters a cycle late.
  wire nonzero_wait = tag_valid && !head_end;
  reg [`MW_LCYC_W-1:0] cycle_class;
  reg [`MW_LCYC_W-1:0] cycle_class_reg;

  always @(*) begin
    if (issue_nonzero) cycle_class = `MW_LCYC_NNZ;
    else if (nonzero_wait && !room) cycle_class = `MW_LCYC_Y;
    else if (nonzero_wait) cycle_class = `MW_LCYC_X;
    else cycle_class = `MW_LCYC_STREAM;
  end

  always @(posedge clk) begin
    if (!rst_n) cycle_class_reg <= `MW_LCYC_STREAM;
    else cycle_class_reg <= cycle_class;
  end

  assign m_cycle_class = cycle_class_reg;

  assign idle = !job_valid_reg && !pick_valid_reg && !req_valid_reg &&
      (tag_count == {TAG_COUNT_W{1'b0}}) && (reserved_reg == {OUT_COUNT_W{1'b0}}) &&
      (delay_valid_reg == {MUL_LAT{1'b0}});

endmodule
