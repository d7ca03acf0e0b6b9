// Mweru-SpMV descriptor fetch and check

`include "mw_defs.vh"

module mw_cmd_dsc #(
    parameter LANES        = 16,
    parameter TILE_ENTRIES = 16384
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      fetch_allowed,
    input  wire [`MW_AXI_ADDR_W-1:0] dring_base,
    input  wire [`MW_RING_IDX_W-1:0] dring_cons,
    output wire                      m_dsc_req_valid,
    input  wire                      m_dsc_req_ready,
    output wire [`MW_AXI_ADDR_W-1:0] m_dsc_req_addr,
    input  wire                      s_dsc_rsp_valid,
    output wire                      s_dsc_rsp_ready,
    input  wire [`MW_AXI_DATA_W-1:0] s_dsc_rsp_data,
    input  wire                      s_dsc_rsp_err,
    input  wire                      s_dsc_rsp_last,
    output wire                      idle,
    output wire                      fetching,
    output wire                      hold_valid,
    input  wire                      hold_take,
    input  wire                      hold_drop,
    output wire [  `MW_STATUS_W-1:0] hold_status,
    output wire [  `MW_DETAIL_W-1:0] hold_detail,
    output wire [              31:0] hold_tag,
    output wire                      hold_prec,
    output wire                      hold_fmt,
    output wire                      hold_fence,
    output wire                      hold_irq,
    output wire [     `MW_DIM_W-1:0] hold_m,
    output wire [     `MW_DIM_W-1:0] hold_n,
    output wire [     `MW_DIM_W-1:0] hold_h,
    output wire [     `MW_DIM_W-1:0] hold_w,
    output wire [      `MW_FP_W-1:0] hold_alpha,
    output wire [      `MW_FP_W-1:0] hold_beta,
    output wire [`MW_AXI_ADDR_W-1:0] hold_xaddr,
    output wire [`MW_AXI_ADDR_W-1:0] hold_yaddr,
    output wire [`MW_AXI_ADDR_W-1:0] hold_ltaddr,
    output wire [`MW_AXI_ADDR_W-1:0] hold_ttaddr
);

  localparam AW = `MW_AXI_ADDR_W;
  localparam DIMW = `MW_DIM_W;
  localparam [31:0] LANES_32 = LANES;
  localparam [7:0] LANES_8 = LANES_32[7:0];
  localparam [DIMW-1:0] TILE_MAX = TILE_ENTRIES;

  localparam [2:0] D_IDLE = 3'd0;
  localparam [2:0] D_REQ = 3'd1;
  localparam [2:0] D_DATA = 3'd2;
  localparam [2:0] D_CHECK = 3'd3;
  localparam [2:0] D_HOLD = 3'd4;

  reg  [             2:0] state_reg;
  reg  [          AW-1:0] req_addr_reg;
  reg  [             1:0] beat_reg;
  reg                     rsp_err_reg;

  // Captured fields
  reg  [            23:0] ctrl_reg;
  reg  [            31:0] tag_reg;
  reg  [        DIMW-1:0] m_reg;
  reg  [        DIMW-1:0] n_reg;
  reg  [        DIMW-1:0] h_reg;
  reg  [        DIMW-1:0] w_reg;
  reg  [    `MW_FP_W-1:0] alpha_reg;
  reg  [    `MW_FP_W-1:0] beta_reg;
  reg  [          AW-1:0] xaddr_reg;
  reg  [          AW-1:0] yaddr_reg;
  reg  [          AW-1:0] ltaddr_reg;
  reg  [          AW-1:0] ttaddr_reg;
  reg  [             3:0] addr_high_reg;
  reg  [             3:0] addr_low_reg;
  reg  [`MW_STATUS_W-1:0] status_reg;
  reg  [`MW_DETAIL_W-1:0] detail_reg;

  wire                    req_fire = m_dsc_req_valid && m_dsc_req_ready;
  wire                    rsp_fire = s_dsc_rsp_valid && s_dsc_rsp_ready;
  wire [            63:0] word0 = s_dsc_rsp_data[63:0];
  wire [            63:0] word1 = s_dsc_rsp_data[127:64];
  wire [            63:0] word2 = s_dsc_rsp_data[191:128];
  wire [            63:0] word3 = s_dsc_rsp_data[255:192];

  // Sequence the fetch
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= D_IDLE;
      beat_reg    <= 2'd0;
      rsp_err_reg <= 1'b0;
    end else begin
      case (state_reg)
        D_IDLE: begin
          if (fetch_allowed) state_reg <= D_REQ;
        end
        D_REQ: begin
          beat_reg    <= 2'd0;
          rsp_err_reg <= 1'b0;
          if (req_fire) state_reg <= D_DATA;
        end
        D_DATA: begin
          if (rsp_fire) begin
            beat_reg    <= beat_reg + 1'b1;
            rsp_err_reg <= rsp_err_reg || s_dsc_rsp_err || (s_dsc_rsp_last && (beat_reg != 2'd3));
            if (s_dsc_rsp_last) state_reg <= D_CHECK;
          end
        end
        D_CHECK: begin
          state_reg <= hold_drop ? D_IDLE : D_HOLD;
        end
        D_HOLD: begin
          if (hold_take || hold_drop) state_reg <= D_IDLE;
        end
        default: state_reg <= D_IDLE;
      endcase
    end
  end

  // Form the ring address
  always @(posedge clk) begin
    if (state_reg == D_IDLE && fetch_allowed) begin
      req_addr_reg <= dring_base + {{(AW - `MW_RING_IDX_W - 7) {1'b0}}, dring_cons, 7'd0};
    end
  end

  // Capture the control word
  // Reset it, because the command logic decodes its fence bit whenever a
  // descriptor is held.
  always @(posedge clk) begin
    if (!rst_n) ctrl_reg <= 24'd0;
    else if (rsp_fire && (beat_reg == 2'd0)) ctrl_reg <= word0[23:0];
  end

  // Capture beats
  always @(posedge clk) begin
    if (rsp_fire) begin
      case (beat_reg)
        2'd0: begin
          tag_reg <= word0[63:32];
          m_reg   <= word1[31:0];
          n_reg   <= word1[63:32];
          h_reg   <= word2[31:0];
          w_reg   <= word2[63:32];
        end
        2'd1: begin
          alpha_reg        <= word0;
          beta_reg         <= word1;
          xaddr_reg        <= word2[AW-1:0];
          yaddr_reg        <= word3[AW-1:0];
          addr_high_reg[0] <= |word2[63:AW];
          addr_high_reg[1] <= |word3[63:AW];
          addr_low_reg[0]  <= |word2[4:0];
          addr_low_reg[1]  <= |word3[4:0];
        end
        2'd2: begin
          ltaddr_reg       <= word0[AW-1:0];
          ttaddr_reg       <= word1[AW-1:0];
          addr_high_reg[2] <= |word0[63:AW];
          addr_high_reg[3] <= |word1[63:AW];
          addr_low_reg[2]  <= |word0[4:0];
          addr_low_reg[3]  <= |word1[4:0];
        end
        default: ;
      endcase
    end
  end

  // Check fields
  wire elem_b32 = ctrl_reg[`MW_DCTL_PREC];
  wire [AW:0] y_bytes = elem_b32 ? {15'd0, m_reg, 2'b00} : {14'd0, m_reg, 3'b000};
  wire [AW:0] x_bytes = elem_b32 ? {15'd0, n_reg, 2'b00} : {14'd0, n_reg, 3'b000};
  wire [AW:0] y_end = {1'b0, yaddr_reg} + y_bytes;
  wire [AW:0] x_end = {1'b0, xaddr_reg} + x_bytes;
  wire y_beyond = y_end[AW] && (|y_end[AW-1:0]);
  wire x_beyond = x_end[AW] && (|x_end[AW-1:0]);

  wire bad_opcode = ctrl_reg[`MW_DCTL_OPCODE] != `MW_OPCODE_SPMV;
  wire bad_lanes = ctrl_reg[`MW_DCTL_LANES] != LANES_8;
  wire bad_size = (m_reg == {DIMW{1'b0}}) || m_reg[DIMW-1] ||
      (n_reg == {DIMW{1'b0}}) || n_reg[DIMW-1];
  wire bad_h = (h_reg == {DIMW{1'b0}}) || (|h_reg[4:0]) || (h_reg > TILE_MAX);
  wire bad_w = (w_reg == {DIMW{1'b0}}) || (|w_reg[4:0]) || (w_reg > TILE_MAX);
  wire bad_align = |addr_low_reg;
  wire bad_addr = (|addr_high_reg) || y_beyond || x_beyond;

  reg [`MW_DETAIL_W-1:0] invalid_bits;

  always @(*) begin
    invalid_bits                = {`MW_DETAIL_W{1'b0}};
    invalid_bits[`MW_DI_OPCODE] = bad_opcode;
    invalid_bits[`MW_DI_LANES]  = bad_lanes;
    invalid_bits[`MW_DI_SIZE]   = bad_size;
    invalid_bits[`MW_DI_TILE]   = bad_h || bad_w;
    invalid_bits[`MW_DI_ALIGN]  = bad_align;
    invalid_bits[`MW_DI_ADDR]   = bad_addr;
  end

  // Register verdict
  // Reset the status, because the command logic compares it with OK to pick
  // between a job and an error record.
  always @(posedge clk) begin
    if (!rst_n) status_reg <= `MW_ST_OK;
    else if (state_reg == D_CHECK) begin
      if (rsp_err_reg) status_reg <= `MW_ST_READ_ERROR;
      else if (|invalid_bits) status_reg <= `MW_ST_DESC_INVALID;
      else status_reg <= `MW_ST_OK;
    end
  end

  always @(posedge clk) begin
    if (state_reg == D_CHECK) begin
      if (rsp_err_reg) detail_reg <= {{(`MW_DETAIL_W - AW) {1'b0}}, req_addr_reg};
      else if (|invalid_bits) detail_reg <= invalid_bits;
      else detail_reg <= {`MW_DETAIL_W{1'b0}};
    end
  end

  // Ignore reserved control bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, ctrl_reg[15:12]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Drive outputs
  assign m_dsc_req_valid = rst_n && (state_reg == D_REQ);
  assign m_dsc_req_addr  = req_addr_reg;
  assign s_dsc_rsp_ready = rst_n && (state_reg == D_DATA);
  assign idle            = (state_reg == D_IDLE);
  assign fetching        = (state_reg == D_REQ) || (state_reg == D_DATA);
  assign hold_valid      = (state_reg == D_HOLD);
  assign hold_status     = status_reg;
  assign hold_detail     = detail_reg;
  assign hold_tag        = tag_reg;
  assign hold_prec       = ctrl_reg[`MW_DCTL_PREC];
  assign hold_fmt        = ctrl_reg[`MW_DCTL_FMT];
  assign hold_fence      = ctrl_reg[`MW_DCTL_FENCE];
  assign hold_irq        = ctrl_reg[`MW_DCTL_IRQ];
  assign hold_m          = m_reg;
  assign hold_n          = n_reg;
  assign hold_h          = h_reg;
  assign hold_w          = w_reg;
  assign hold_alpha      = alpha_reg;
  assign hold_beta       = beta_reg;
  assign hold_xaddr      = xaddr_reg;
  assign hold_yaddr      = yaddr_reg;
  assign hold_ltaddr     = ltaddr_reg;
  assign hold_ttaddr     = ttaddr_reg;

endmodule
