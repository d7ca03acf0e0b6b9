// Mweru-SpMV performance and event counters

`include "mw_defs.vh"

module mw_cmd_cnt #(
    parameter LANES    = 16,
    parameter RD_PORTS = 8
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // register access
    input  wire                        read_en,
    input  wire [  `MW_APB_ADDR_W-1:0] offset,
    input  wire                        clear,
    input  wire                        hold,
    input  wire [   `MW_CNT_SEL_W-1:0] lane_sel,
    output reg  [  `MW_APB_DATA_W-1:0] rdata,
    output reg                         hit,
    // events
    input  wire                        job_done,
    input  wire                        nnz_add_valid,
    input  wire [  `MW_CNT_WIDE_W-1:0] nnz_add,
    input  wire                        datapath_active,
    input  wire [        RD_PORTS-1:0] rd_beats,
    input  wire                        wr_beat,
    input  wire [   `MW_ECC_CNT_W-1:0] xecc_corr,
    input  wire [   `MW_ECC_CNT_W-1:0] yecc_corr,
    input  wire [   `MW_ECC_CNT_W-1:0] xecc_uncorr,
    input  wire [   `MW_ECC_CNT_W-1:0] yecc_uncorr,
    input  wire [           LANES-1:0] lane_busy,
    input  wire [LANES*`MW_LCYC_W-1:0] lane_class
);

  localparam CW = `MW_CNT_W;
  localparam WW = `MW_CNT_WIDE_W;
  localparam HW = `MW_APB_DATA_W;
  localparam CLASS_W = `MW_LCYC_W;
  localparam ECC_W = `MW_ECC_CNT_W;
  localparam ECC_SUM_W = ECC_W + 1;
  localparam BEAT_SHIFT = $clog2(`MW_BEAT_BYTES);
  localparam BEAT_CNT_W = WW - BEAT_SHIFT;
  localparam PORT_SUM_W = $clog2(RD_PORTS + 1);
  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam [`MW_CNT_SEL_W:0] LANES_SEL = LANES;

  // Job counters
  reg [CW-1:0] jobs_reg;
  reg [WW-1:0] nnz_reg;
  reg [WW-1:0] busy_reg;

  // Traffic and SECDED counters, one register stage behind their events
  reg [RD_PORTS-1:0] rd_beats_reg;
  reg wr_beat_reg;
  reg [BEAT_CNT_W-1:0] rd_count_reg;
  reg [BEAT_CNT_W-1:0] wr_count_reg;
  reg [ECC_SUM_W-1:0] corr_sum_reg;
  reg [ECC_SUM_W-1:0] uncorr_sum_reg;
  reg [CW-1:0] corr_count_reg;
  reg [CW-1:0] uncorr_count_reg;

  // High halves latched by the low-half reads
  reg [HW-1:0] nnz_high_reg;
  reg [HW-1:0] busy_high_reg;
  reg [HW-1:0] rd_high_reg;
  reg [HW-1:0] wr_high_reg;

  // Selected lane, registered for the read mux
  reg [CW-1:0] view_nnz_reg;
  reg [CW-1:0] view_x_reg;
  reg [CW-1:0] view_stream_reg;
  reg [CW-1:0] view_y_reg;
  reg [CW-1:0] view_busy_reg;

  wire [LANES*CW-1:0] lane_nnz;
  wire [LANES*CW-1:0] lane_x;
  wire [LANES*CW-1:0] lane_stream;
  wire [LANES*CW-1:0] lane_y;

  wire [WW-1:0] rd_bytes = {rd_count_reg, {BEAT_SHIFT{1'b0}}};
  wire [WW-1:0] wr_bytes = {wr_count_reg, {BEAT_SHIFT{1'b0}}};

  // Count jobs, nonzeros and datapath cycles
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      jobs_reg <= {CW{1'b0}};
      nnz_reg  <= {WW{1'b0}};
      busy_reg <= {WW{1'b0}};
    end else if (!hold) begin
      if (job_done) jobs_reg <= jobs_reg + 1'b1;
      if (nnz_add_valid) nnz_reg <= nnz_reg + nnz_add;
      if (datapath_active) busy_reg <= busy_reg + 1'b1;
    end
  end

  // Add up the read beats of all ports
  reg [PORT_SUM_W-1:0] port_sum;
  integer port;

  always @(*) begin
    port_sum = {PORT_SUM_W{1'b0}};
    for (port = 0; port < RD_PORTS; port = port + 1) begin
      port_sum = port_sum + {{(PORT_SUM_W - 1) {1'b0}}, rd_beats_reg[port]};
    end
  end

  // Register the events at the unit edge
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_beats_reg   <= {RD_PORTS{1'b0}};
      wr_beat_reg    <= 1'b0;
      corr_sum_reg   <= {ECC_SUM_W{1'b0}};
      uncorr_sum_reg <= {ECC_SUM_W{1'b0}};
    end else begin
      rd_beats_reg   <= rd_beats;
      wr_beat_reg    <= wr_beat;
      corr_sum_reg   <= {1'b0, xecc_corr} + {1'b0, yecc_corr};
      uncorr_sum_reg <= {1'b0, xecc_uncorr} + {1'b0, yecc_uncorr};
    end
  end

  // Count beats and SECDED words
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_count_reg     <= {BEAT_CNT_W{1'b0}};
      wr_count_reg     <= {BEAT_CNT_W{1'b0}};
      corr_count_reg   <= {CW{1'b0}};
      uncorr_count_reg <= {CW{1'b0}};
    end else if (!hold) begin
      rd_count_reg     <= rd_count_reg + {{(BEAT_CNT_W - PORT_SUM_W) {1'b0}}, port_sum};
      wr_count_reg     <= wr_count_reg + {{(BEAT_CNT_W - 1) {1'b0}}, wr_beat_reg};
      corr_count_reg   <= corr_count_reg + {{(CW - ECC_SUM_W) {1'b0}}, corr_sum_reg};
      uncorr_count_reg <= uncorr_count_reg + {{(CW - ECC_SUM_W) {1'b0}}, uncorr_sum_reg};
    end
  end

  // Count the cycle classes of each lane
  // The class arrives registered twice, once in the lane and once here, and
  // the sequencer's busy window is delayed to match.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg [CLASS_W-1:0] class_reg;
      reg [     CW-1:0] nnz_count_reg;
      reg [     CW-1:0] x_count_reg;
      reg [     CW-1:0] stream_count_reg;
      reg [     CW-1:0] y_count_reg;

      always @(posedge clk) begin
        if (!rst_n) class_reg <= `MW_LCYC_STREAM;
        else class_reg <= lane_class[lane*CLASS_W+:CLASS_W];
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          nnz_count_reg    <= {CW{1'b0}};
          x_count_reg      <= {CW{1'b0}};
          stream_count_reg <= {CW{1'b0}};
          y_count_reg      <= {CW{1'b0}};
        end else if (lane_busy[lane] && !hold) begin
          case (class_reg)
            `MW_LCYC_NNZ: nnz_count_reg <= nnz_count_reg + 1'b1;
            `MW_LCYC_X:   x_count_reg <= x_count_reg + 1'b1;
            `MW_LCYC_Y:   y_count_reg <= y_count_reg + 1'b1;
            default:      stream_count_reg <= stream_count_reg + 1'b1;
          endcase
        end
      end

      assign lane_nnz[lane*CW+:CW]    = nnz_count_reg;
      assign lane_x[lane*CW+:CW]      = x_count_reg;
      assign lane_stream[lane*CW+:CW] = stream_count_reg;
      assign lane_y[lane*CW+:CW]      = y_count_reg;
    end
  endgenerate

  // Select a lane and form its busy count
  // Every busy cycle falls in exactly one class, so the busy count is the sum
  // of the four class counts and needs no counter of its own.
  wire [LANE_W-1:0] lane_index = lane_sel[LANE_W-1:0];
  wire lane_sel_ok = ({1'b0, lane_sel} < LANES_SEL);
  wire [CW-1:0] pick_nnz = lane_nnz[lane_index*CW+:CW];
  wire [CW-1:0] pick_x = lane_x[lane_index*CW+:CW];
  wire [CW-1:0] pick_stream = lane_stream[lane_index*CW+:CW];
  wire [CW-1:0] pick_y = lane_y[lane_index*CW+:CW];

  always @(posedge clk) begin
    if (!rst_n || !lane_sel_ok) begin
      view_nnz_reg    <= {CW{1'b0}};
      view_x_reg      <= {CW{1'b0}};
      view_stream_reg <= {CW{1'b0}};
      view_y_reg      <= {CW{1'b0}};
      view_busy_reg   <= {CW{1'b0}};
    end else begin
      view_nnz_reg    <= pick_nnz;
      view_x_reg      <= pick_x;
      view_stream_reg <= pick_stream;
      view_y_reg      <= pick_y;
      view_busy_reg   <= pick_nnz + pick_x + pick_stream + pick_y;
    end
  end

  // Latch the high half when the low half is read
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      nnz_high_reg  <= {HW{1'b0}};
      busy_high_reg <= {HW{1'b0}};
      rd_high_reg   <= {HW{1'b0}};
      wr_high_reg   <= {HW{1'b0}};
    end else if (read_en) begin
      if (offset == `MW_REG_CNT_NNZ_LO) nnz_high_reg <= nnz_reg[WW-1:HW];
      if (offset == `MW_REG_CNT_BUSY_LO) busy_high_reg <= busy_reg[WW-1:HW];
      if (offset == `MW_REG_CNT_RD_BYTES_LO) rd_high_reg <= rd_bytes[WW-1:HW];
      if (offset == `MW_REG_CNT_WR_BYTES_LO) wr_high_reg <= wr_bytes[WW-1:HW];
    end
  end

  // Select read data
  always @(*) begin
    hit   = 1'b1;
    rdata = {HW{1'b0}};
    case (offset)
      `MW_REG_CNT_JOBS:              rdata = jobs_reg;
      `MW_REG_CNT_NNZ_LO:            rdata = nnz_reg[HW-1:0];
      `MW_REG_CNT_NNZ_HI:            rdata = nnz_high_reg;
      `MW_REG_CNT_BUSY_LO:           rdata = busy_reg[HW-1:0];
      `MW_REG_CNT_BUSY_HI:           rdata = busy_high_reg;
      `MW_REG_CNT_RD_BYTES_LO:       rdata = rd_bytes[HW-1:0];
      `MW_REG_CNT_RD_BYTES_HI:       rdata = rd_high_reg;
      `MW_REG_CNT_WR_BYTES_LO:       rdata = wr_bytes[HW-1:0];
      `MW_REG_CNT_WR_BYTES_HI:       rdata = wr_high_reg;
      `MW_REG_CNT_ECC_CORR:          rdata = corr_count_reg;
      `MW_REG_CNT_ECC_UNCORR:        rdata = uncorr_count_reg;
      `MW_REG_CNT_LANE_BUSY:         rdata = view_busy_reg;
      `MW_REG_CNT_LANE_NNZ:          rdata = view_nnz_reg;
      `MW_REG_CNT_LANE_STALL_X:      rdata = view_x_reg;
      `MW_REG_CNT_LANE_STALL_STREAM: rdata = view_stream_reg;
      `MW_REG_CNT_LANE_STALL_Y:      rdata = view_y_reg;
      default:                       hit = 1'b0;
    endcase
  end

endmodule
