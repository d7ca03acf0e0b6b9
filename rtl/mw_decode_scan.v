// Decoder lane-order prefix scan

module mw_decode_scan #(
    parameter LANES = 16,
    parameter SUM_W = 21,
    parameter PAYLOAD_W = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   enable,
    input  wire                   flush,
    input  wire                   s_valid,
    input  wire [LANES*SUM_W-1:0] s_sum,
    input  wire [      LANES-1:0] s_has,
    input  wire [      LANES-1:0] s_full,
    input  wire [  PAYLOAD_W-1:0] s_payload,
    output wire                   m_valid,
    output wire [LANES*SUM_W-1:0] m_sum,
    output wire [      LANES-1:0] m_has,
    output wire [      LANES-1:0] m_full,
    output wire [  PAYLOAD_W-1:0] m_payload,
    output wire                   busy
);

  localparam LEVELS = $clog2(LANES);

  wire [LEVELS-1:0] level_valid;

  genvar level;
  genvar lane;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam DISTANCE = 1 << level;

      wire                   in_valid;
      wire [LANES*SUM_W-1:0] in_sum;
      wire [      LANES-1:0] in_has;
      wire [      LANES-1:0] in_full;
      wire [  PAYLOAD_W-1:0] in_payload;
      wire [LANES*SUM_W-1:0] out_sum;
      wire [      LANES-1:0] out_has;
      wire [      LANES-1:0] out_full;

      reg                    valid_reg;
      reg  [LANES*SUM_W-1:0] sum_reg;
      reg  [      LANES-1:0] has_reg;
      reg  [      LANES-1:0] full_reg;
      reg  [  PAYLOAD_W-1:0] payload_reg;

      // Select the level input
      if (level == 0) begin : g_first
        assign in_valid = s_valid;
        assign in_sum = s_sum;
        assign in_has = s_has;
        assign in_full = s_full;
        assign in_payload = s_payload;
      end else begin : g_next
        assign in_valid = g_level[level-1].valid_reg;
        assign in_sum = g_level[level-1].sum_reg;
        assign in_has = g_level[level-1].has_reg;
        assign in_full = g_level[level-1].full_reg;
        assign in_payload = g_level[level-1].payload_reg;
      end

      // Combine each lane with the lane DISTANCE below it
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (lane < DISTANCE) begin : g_pass
          assign out_sum[lane*SUM_W+:SUM_W] = in_sum[lane*SUM_W+:SUM_W];
          assign out_has[lane] = in_has[lane];
          assign out_full[lane] = in_full[lane];
        end else begin : g_join
          assign out_sum[lane*SUM_W+:SUM_W] = in_sum[lane*SUM_W+:SUM_W] +
              in_sum[(lane-DISTANCE)*SUM_W+:SUM_W];
          assign out_has[lane] = in_has[lane] || in_has[lane-DISTANCE];
          assign out_full[lane] = in_has[lane] ? in_full[lane] : in_full[lane-DISTANCE];
        end
      end

      assign level_valid[level] = valid_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          valid_reg <= 1'b0;
        end else if (enable) begin
          valid_reg <= in_valid;
        end
      end

      always @(posedge clk) begin
        if (enable && in_valid) begin
          sum_reg <= out_sum;
          has_reg <= out_has;
          full_reg <= out_full;
          payload_reg <= in_payload;
        end
      end
    end
  endgenerate

  // Report the last level
  assign m_valid = g_level[LEVELS-1].valid_reg;
  assign m_sum = g_level[LEVELS-1].sum_reg;
  assign m_has = g_level[LEVELS-1].has_reg;
  assign m_full = g_level[LEVELS-1].full_reg;
  assign m_payload = g_level[LEVELS-1].payload_reg;

  assign busy = |level_valid;

endmodule
