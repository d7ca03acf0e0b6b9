// Mweru-SpMV lane and tile table reader

`include "mw_defs.vh"

module mw_seq_tbl #(
    parameter LANES      = 16,
    parameter TILE_DEPTH = 4
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      start,
    input  wire                      drop,
    input  wire [     `MW_DIM_W-1:0] job_m,
    input  wire [     `MW_DIM_W-1:0] job_n,
    input  wire [     `MW_DIM_W-1:0] job_h,
    input  wire [     `MW_DIM_W-1:0] job_w,
    input  wire [`MW_AXI_ADDR_W-1:0] job_ltaddr,
    input  wire [`MW_AXI_ADDR_W-1:0] job_ttaddr,
    output wire                      m_tbl_req_valid,
    input  wire                      m_tbl_req_ready,
    output wire [`MW_AXI_ADDR_W-1:0] m_tbl_req_addr,
    output wire [               3:0] m_tbl_req_beats,
    input  wire                      s_tbl_rsp_valid,
    output wire                      s_tbl_rsp_ready,
    input  wire [`MW_AXI_DATA_W-1:0] s_tbl_rsp_data,
    input  wire                      s_tbl_rsp_err,
    output wire                      m_lane_valid,
    input  wire                      m_lane_ready,
    output wire [               3:0] m_lane_index,
    output wire [`MW_AXI_ADDR_W-1:0] m_lane_val_addr,
    output wire [`MW_AXI_ADDR_W-1:0] m_lane_idx_addr,
    output wire [`MW_AXI_ADDR_W-1:0] m_lane_str_addr,
    output wire                      m_credit_valid,
    input  wire                      m_credit_ready,
    output wire [      LANES*32-1:0] m_credit_nnz,
    output wire [      LANES*32-1:0] m_credit_str,
    output wire                      m_credit_last,
    output wire                      tile_valid,
    input  wire                      tile_ready,
    output wire [      LANES*64-1:0] tile_data,
    output wire                      beat_seen,
    output wire                      lane_bad,
    output wire                      lanes_done,
    output wire                      rsp_error,
    output wire [`MW_AXI_ADDR_W-1:0] rsp_error_addr
);

  localparam AW = `MW_AXI_ADDR_W;
  localparam TILE_W = LANES * 64;
  localparam TAG_DEPTH = 16;
  localparam TAG_W = 2 + 4 + AW;
  localparam TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam [31:0] LANES_32 = LANES;
  localparam [4:0] LANES_5 = LANES_32[4:0];

  // Owners of a table burst
  localparam [1:0] OWN_LANE = 2'd0;
  localparam [1:0] OWN_CREDIT = 2'd1;
  localparam [1:0] OWN_TILE = 2'd2;

  // Request state
  reg [AW-1:0] lane_ptr_reg;
  reg [4:0] lane_left_reg;
  reg req_valid_reg;
  reg [AW-1:0] req_addr_reg;
  reg [3:0] req_beats_reg;
  reg turn_reg;

  // Response state
  reg [3:0] rsp_beat_reg;
  reg [4:0] lanes_seen_reg;
  reg [4:0] lanes_sent_reg;
  reg lane_valid_reg;
  reg [3:0] lane_index_reg;
  reg [AW-1:0] lane_val_reg;
  reg [AW-1:0] lane_idx_reg;
  reg [AW-1:0] lane_str_reg;

  wire req_fire = m_tbl_req_valid && m_tbl_req_ready;
  wire rsp_fire = s_tbl_rsp_valid && s_tbl_rsp_ready;
  wire req_slot = !req_valid_reg || req_fire;
  wire lane_phase = (lane_left_reg != 5'd0);

  // Reader wires
  wire credit_want;
  wire [AW-1:0] credit_want_addr;
  wire [3:0] credit_want_beats;
  wire tile_want;
  wire [AW-1:0] tile_want_addr;
  wire [3:0] tile_want_beats;
  wire credit_entry_valid;
  wire [TILE_W-1:0] credit_entry_data;
  wire credit_complete;
  wire credit_last;
  wire credit_pop;
  wire tile_complete;
  wire tile_last;
  wire tile_pop;
  wire tag_push_ready;
  wire tag_valid;
  wire [TAG_W-1:0] tag_data;
  wire [TAG_CNT_W-1:0] tag_count;

  // Size the lane table burst
  wire [3:0] lane_room = 4'd8 - {1'b0, lane_ptr_reg[7:5]};
  wire [3:0] lane_burst = (lane_left_reg < {1'b0, lane_room}) ? lane_left_reg[3:0] : lane_room;

  // Pick the next burst
  // The lane table goes first; after it the credit and tile readers take
  // turns, so that neither can hold the port while the other waits.
  wire can_issue = req_slot && tag_push_ready && !drop;
  wire pick_lane = can_issue && lane_phase;
  wire pick_credit = can_issue && !lane_phase && credit_want && (!tile_want || !turn_reg);
  wire pick_tile = can_issue && !lane_phase && tile_want && !pick_credit;
  wire issue = pick_lane || pick_credit || pick_tile;
  reg [AW-1:0] issue_addr;
  reg [3:0] issue_beats;
  reg [1:0] issue_owner;

  always @(*) begin
    if (pick_lane) begin
      issue_addr  = lane_ptr_reg;
      issue_beats = lane_burst;
      issue_owner = OWN_LANE;
    end else if (pick_credit) begin
      issue_addr  = credit_want_addr;
      issue_beats = credit_want_beats;
      issue_owner = OWN_CREDIT;
    end else begin
      issue_addr  = tile_want_addr;
      issue_beats = tile_want_beats;
      issue_owner = OWN_TILE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      lane_left_reg <= 5'd0;
      lane_ptr_reg  <= {AW{1'b0}};
      turn_reg      <= 1'b0;
    end else if (start) begin
      req_valid_reg <= 1'b0;
      lane_left_reg <= LANES_5;
      lane_ptr_reg  <= job_ltaddr;
      turn_reg      <= 1'b0;
    end else if (drop) begin
      req_valid_reg <= 1'b0;
      lane_left_reg <= 5'd0;
    end else begin
      if (req_fire) req_valid_reg <= 1'b0;
      if (issue) begin
        req_valid_reg <= 1'b1;
        req_addr_reg  <= issue_addr;
        req_beats_reg <= issue_beats;
      end
      if (pick_lane) begin
        lane_left_reg <= lane_left_reg - {1'b0, lane_burst};
        lane_ptr_reg  <= lane_ptr_reg + {{(AW - 9) {1'b0}}, lane_burst, 5'd0};
      end
      if (pick_credit) turn_reg <= 1'b1;
      if (pick_tile) turn_reg <= 1'b0;
    end
  end

  // Remember the owner of every burst
  wire [1:0] tag_owner = tag_data[TAG_W-1-:2];
  wire [3:0] tag_beats = tag_data[AW+:4];
  wire [AW-1:0] tag_addr = tag_data[AW-1:0];
  wire lane_beat_pending = tag_valid && (tag_owner == OWN_LANE);

  mw_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tags (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(tag_push_ready),
      .s_data ({issue_owner, issue_beats, issue_addr}),
      .m_valid(tag_valid),
      .m_ready(rsp_fire && tag_valid && (rsp_beat_reg == tag_beats - 1'b1)),
      .m_data (tag_data),
      .count  (tag_count),
      .flush  (start || drop)
  );

  // Route response beats
  wire owned = tag_valid && !drop;
  wire lane_beat = rsp_fire && owned && (tag_owner == OWN_LANE);
  wire credit_beat = rsp_fire && owned && (tag_owner == OWN_CREDIT);
  wire tile_beat = rsp_fire && owned && (tag_owner == OWN_TILE);

  always @(posedge clk) begin
    if (!rst_n || start || drop) rsp_beat_reg <= 4'd0;
    else if (rsp_fire && tag_valid) begin
      rsp_beat_reg <= (rsp_beat_reg == tag_beats - 1'b1) ? 4'd0 : rsp_beat_reg + 1'b1;
    end
  end

  // Check and hold one lane entry for mw_fetch
  wire [63:0] val_word = s_tbl_rsp_data[63:0];
  wire [63:0] idx_word = s_tbl_rsp_data[127:64];
  wire [63:0] str_word = s_tbl_rsp_data[191:128];
  wire entry_bad = (|val_word[63:AW]) || (|val_word[4:0]) || (|idx_word[63:AW]) ||
      (|idx_word[4:0]) || (|str_word[63:AW]) || (|str_word[4:0]);
  wire lane_take = lane_beat && !s_tbl_rsp_err;
  wire lane_fire = m_lane_valid && m_lane_ready;

  always @(posedge clk) begin
    if (!rst_n || start || drop) begin
      lanes_seen_reg <= 5'd0;
      lanes_sent_reg <= 5'd0;
      lane_valid_reg <= 1'b0;
    end else begin
      if (lane_beat) lanes_seen_reg <= lanes_seen_reg + 1'b1;
      if (lane_fire) begin
        lane_valid_reg <= 1'b0;
        lanes_sent_reg <= lanes_sent_reg + 1'b1;
      end
      if (lane_take && !entry_bad) begin
        lane_valid_reg <= 1'b1;
        lane_index_reg <= lanes_seen_reg[3:0];
        lane_val_reg   <= val_word[AW-1:0];
        lane_idx_reg   <= idx_word[AW-1:0];
        lane_str_reg   <= str_word[AW-1:0];
      end
    end
  end

  // Credit reader
  // Credits run ahead of the decoder as far as the table allows, because the
  // stream fetch only reads whole beats until the last credit of the job.
  mw_seq_tiles #(
      .LANES(LANES),
      .DEPTH(TILE_DEPTH)
  ) u_credit_tiles (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .drop          (drop),
      .enable        (!lane_phase),
      .job_m         (job_m),
      .job_n         (job_n),
      .job_h         (job_h),
      .job_w         (job_w),
      .job_ttaddr    (job_ttaddr),
      .want          (credit_want),
      .want_addr     (credit_want_addr),
      .want_beats    (credit_want_beats),
      .grant         (pick_credit),
      .beat_valid    (credit_beat),
      .entry_complete(credit_complete),
      .entry_last    (credit_last),
      .entry_pop     (credit_pop)
  );

  // Tile reader for the walk

  mw_seq_tiles #(
      .LANES(LANES),
      .DEPTH(TILE_DEPTH)
  ) u_walk_tiles (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .drop          (drop),
      .enable        (!lane_phase),
      .job_m         (job_m),
      .job_n         (job_n),
      .job_h         (job_h),
      .job_w         (job_w),
      .job_ttaddr    (job_ttaddr),
      .want          (tile_want),
      .want_addr     (tile_want_addr),
      .want_beats    (tile_want_beats),
      .grant         (pick_tile),
      .beat_valid    (tile_beat),
      .entry_complete(tile_complete),
      .entry_last    (tile_last),
      .entry_pop     (tile_pop)
  );

  // Entries of both readers
  wire tile_entry_last;

  mw_seq_store #(
      .LANES(LANES),
      .DEPTH(TILE_DEPTH)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (start || drop),
      .s_valid   ({tile_beat, credit_beat}),
      .s_data    (s_tbl_rsp_data),
      .s_complete({tile_complete, credit_complete}),
      .s_last    ({tile_last, credit_last}),
      .m_valid   ({tile_valid, credit_entry_valid}),
      .m_pop     ({tile_pop, credit_pop}),
      .m_data    ({tile_data, credit_entry_data}),
      .m_last    ({tile_entry_last, m_credit_last})
  );

  // Split credits per lane
  reg [LANES*32-1:0] credit_nnz;
  reg [LANES*32-1:0] credit_str;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      credit_nnz[lane*32+:32] = credit_entry_data[lane*64+:32];
      credit_str[lane*32+:32] = credit_entry_data[lane*64+32+:32];
    end
  end

  // Drive outputs
  assign m_tbl_req_valid = rst_n && req_valid_reg && !drop;
  assign m_tbl_req_addr = req_addr_reg;
  assign m_tbl_req_beats = req_beats_reg;
  assign s_tbl_rsp_ready = rst_n && (!lane_beat_pending || !lane_valid_reg || m_lane_ready || drop);
  assign m_lane_valid = rst_n && lane_valid_reg && !drop;
  assign m_lane_index = lane_index_reg;
  assign m_lane_val_addr = lane_val_reg;
  assign m_lane_idx_addr = lane_idx_reg;
  assign m_lane_str_addr = lane_str_reg;
  assign lanes_done = (lanes_sent_reg == LANES_5);
  assign m_credit_valid = rst_n && credit_entry_valid && lanes_done && !drop;
  assign credit_pop = m_credit_valid && m_credit_ready;
  assign tile_pop = tile_valid && tile_ready;
  assign m_credit_nnz = credit_nnz;
  assign m_credit_str = credit_str;
  assign beat_seen = rsp_fire;
  assign lane_bad = lane_take && entry_bad;
  assign rsp_error = rsp_fire && owned && s_tbl_rsp_err;
  assign rsp_error_addr = tag_addr;

  // Tie off unused outputs
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, tag_count, tile_entry_last};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
