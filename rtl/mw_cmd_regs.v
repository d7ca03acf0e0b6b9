// Mweru-SpMV command register file

`include "mw_defs.vh"

module mw_cmd_regs #(
    parameter LANES        = 16,
    parameter RD_PORTS     = 8,
    parameter TILE_ENTRIES = 16384
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [  `MW_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [  `MW_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    output reg  [  `MW_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pready,
    output wire                        s_apb_pslverr,
    output wire                        irq,
    input  wire                        accepted,
    output wire                        ctrl_enable,
    output wire                        sleep_en,
    output wire                        resume_write,
    output wire [  `MW_AXI_ADDR_W-1:0] dring_base,
    output wire [  `MW_RING_IDX_W-1:0] dring_prod,
    output wire [  `MW_RING_IDX_W-1:0] dring_cons,
    output wire [  `MW_AXI_ADDR_W-1:0] cring_base,
    output wire [  `MW_RING_IDX_W-1:0] cring_size,
    output wire [  `MW_RING_IDX_W-1:0] cring_wr,
    output wire [  `MW_RING_IDX_W-1:0] cring_rd,
    output wire [                31:0] axi_attr,
    output wire [                31:0] timeout,
    input  wire                        cons_advance,
    input  wire                        wr_advance,
    input  wire [                 2:0] irq_set,
    input  wire                        stat_busy,
    input  wire                        stat_halted,
    input  wire                        stat_fatal,
    input  wire                        datapath_active,
    input  wire                        last_status_valid,
    input  wire [    `MW_STATUS_W-1:0] last_status,
    input  wire                        fatal_set,
    input  wire [                31:0] fatal_tag,
    input  wire [                 9:0] fatal_status,
    input  wire                        frozen,
    input  wire                        nnz_add_valid,
    input  wire [                63:0] nnz_add,
    // counter events
    input  wire [        RD_PORTS-1:0] rd_beats,
    input  wire                        wr_beat,
    input  wire [           LANES-1:0] lane_busy,
    input  wire [LANES*`MW_LCYC_W-1:0] lane_class,
    // SECDED
    input  wire [   `MW_ECC_CNT_W-1:0] xecc_corr,
    input  wire [   `MW_ECC_CNT_W-1:0] yecc_corr,
    input  wire [   `MW_ECC_CNT_W-1:0] xecc_uncorr,
    input  wire [   `MW_ECC_CNT_W-1:0] yecc_uncorr,
    input  wire                        xecc_err,
    input  wire                        yecc_err,
    input  wire                        xinject_done,
    input  wire                        yinject_done,
    output wire [                 3:0] ecc_inject,
    output wire [   `MW_ECC_BIT_W-1:0] ecc_inject_bit0,
    output wire [   `MW_ECC_BIT_W-1:0] ecc_inject_bit1,
    output wire [       `MW_ROW_W-1:0] ecc_inject_entry
);

  localparam IW = `MW_RING_IDX_W;
  localparam DW = `MW_APB_DATA_W;
  localparam [31:0] LANES_32 = LANES;
  localparam [31:0] RD_PORTS_32 = RD_PORTS;
  localparam [7:0] LANES_8 = LANES_32[7:0];
  localparam [7:0] RD_PORTS_8 = RD_PORTS_32[7:0];
  localparam [31:0] TILE_LOG2_32 = $clog2(TILE_ENTRIES);
  localparam [4:0] TILE_LOG2 = TILE_LOG2_32[4:0];
  localparam [DW-1:0] BUILD_VALUE = {11'd0, TILE_LOG2, RD_PORTS_8, LANES_8};
  localparam [DW-1:0] ATTR_FIELDS = 32'h00FF_77FF;

  // Register state
  reg enable_reg;
  reg sleep_en_reg;
  reg [2:0] irq_status_reg;
  reg [2:0] irq_enable_reg;
  reg irq_reg;
  reg [47:5] dring_base_reg;
  reg [IW-1:0] dring_size_reg;
  reg [IW-1:0] dring_prod_reg;
  reg [IW-1:0] dring_cons_reg;
  reg [47:5] cring_base_reg;
  reg [IW-1:0] cring_size_reg;
  reg [IW-1:0] cring_wr_reg;
  reg [IW-1:0] cring_rd_reg;
  reg [DW-1:0] axi_attr_reg;
  reg [DW-1:0] timeout_reg;
  reg [3:0] ecc_inject_reg;
  reg [`MW_ECC_BIT_W-1:0] inject_bit0_reg;
  reg [`MW_ECC_BIT_W-1:0] inject_bit1_reg;
  reg [`MW_ROW_W-1:0] ecc_entry_reg;
  reg [15:0] ecc_count_reg;
  reg ecc_fail_reg;
  reg [7:0] last_status_reg;
  reg [31:0] fatal_tag_reg;
  reg [9:0] fatal_status_reg;
  reg [`MW_CNT_SEL_W-1:0] lane_sel_reg;

  // Decode access
  wire access = s_apb_psel && s_apb_penable && s_apb_pready;
  wire wr_en = access && s_apb_pwrite;
  wire [11:0] offset = {s_apb_paddr[11:2], 2'b00};
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, s_apb_paddr[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  reg mapped;
  wire [DW-1:0] cnt_rdata;
  wire cnt_hit;
  wire [DW-1:0] strb_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  function [DW-1:0] merge;
    input [DW-1:0] old_value;
    input [DW-1:0] new_value;
    input [DW-1:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // Merge strobed bytes
  // Each merged word is wider than the fields its register keeps.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DW-1:0] ctrl_value = {29'd0, sleep_en_reg, 1'b0, enable_reg};
  wire [DW-1:0] ctrl_merged = merge(ctrl_value, s_apb_pwdata, strb_mask);
  wire [DW-1:0] irq_en_merged = merge({29'd0, irq_enable_reg}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] irq_clear = s_apb_pwdata & strb_mask;
  wire [DW-1:0] dbase_lo_merged = merge({dring_base_reg[31:5], 5'd0}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] dbase_hi_merged = merge({16'd0, dring_base_reg[47:32]}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] dsize_merged = merge({16'd0, dring_size_reg}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] dprod_merged = merge({16'd0, dring_prod_reg}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] cbase_lo_merged = merge({cring_base_reg[31:5], 5'd0}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] cbase_hi_merged = merge({16'd0, cring_base_reg[47:32]}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] csize_merged = merge({16'd0, cring_size_reg}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] crd_merged = merge({16'd0, cring_rd_reg}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] attr_merged = merge(axi_attr_reg, s_apb_pwdata, strb_mask);
  wire [DW-1:0] timeout_merged = merge(timeout_reg, s_apb_pwdata, strb_mask);
  wire [DW-1:0] inject_value = {9'd0, inject_bit1_reg, 1'b0, inject_bit0_reg, 4'd0, ecc_inject_reg};
  wire [DW-1:0] inject_merged = merge(inject_value, s_apb_pwdata, strb_mask);
  wire [DW-1:0] entry_merged = merge({17'd0, ecc_entry_reg}, s_apb_pwdata, strb_mask);
  wire [DW-1:0] ecc_clear = s_apb_pwdata & strb_mask;
  wire [DW-1:0] lane_sel_merged = merge(
      {{(DW - `MW_CNT_SEL_W) {1'b0}}, lane_sel_reg}, s_apb_pwdata, strb_mask
  );
  /* verilator lint_on UNUSEDSIGNAL */

  wire wr_ctrl = wr_en && (offset == `MW_REG_CTRL);
  wire ring_setup = wr_en && !enable_reg;

  // Select read data
  always @(*) begin
    mapped       = 1'b1;
    s_apb_prdata = {DW{1'b0}};
    case (offset)
      `MW_REG_ID:            s_apb_prdata = `MW_ID_VALUE;
      `MW_REG_BUILD:         s_apb_prdata = BUILD_VALUE;
      `MW_REG_CTRL:          s_apb_prdata = ctrl_value;
      `MW_REG_STATUS: begin
        s_apb_prdata[`MW_STAT_BUSY]   = stat_busy;
        s_apb_prdata[`MW_STAT_HALTED] = stat_halted;
        s_apb_prdata[`MW_STAT_FATAL]  = stat_fatal;
        s_apb_prdata[15:8]            = last_status_reg;
      end
      `MW_REG_IRQ_STATUS:    s_apb_prdata = {29'd0, irq_status_reg};
      `MW_REG_IRQ_ENABLE:    s_apb_prdata = {29'd0, irq_enable_reg};
      `MW_REG_DRING_BASE_LO: s_apb_prdata = {dring_base_reg[31:5], 5'd0};
      `MW_REG_DRING_BASE_HI: s_apb_prdata = {16'd0, dring_base_reg[47:32]};
      `MW_REG_DRING_SIZE:    s_apb_prdata = {16'd0, dring_size_reg};
      `MW_REG_DRING_PROD:    s_apb_prdata = {16'd0, dring_prod_reg};
      `MW_REG_DRING_CONS:    s_apb_prdata = {16'd0, dring_cons_reg};
      `MW_REG_CRING_BASE_LO: s_apb_prdata = {cring_base_reg[31:5], 5'd0};
      `MW_REG_CRING_BASE_HI: s_apb_prdata = {16'd0, cring_base_reg[47:32]};
      `MW_REG_CRING_SIZE:    s_apb_prdata = {16'd0, cring_size_reg};
      `MW_REG_CRING_WR:      s_apb_prdata = {16'd0, cring_wr_reg};
      `MW_REG_CRING_RD:      s_apb_prdata = {16'd0, cring_rd_reg};
      `MW_REG_AXI_ATTR:      s_apb_prdata = axi_attr_reg;
      `MW_REG_TIMEOUT:       s_apb_prdata = timeout_reg;
      `MW_REG_ECC_STATUS:    s_apb_prdata = {15'd0, ecc_fail_reg, ecc_count_reg};
      `MW_REG_ECC_INJECT:    s_apb_prdata = inject_value;
      `MW_REG_ECC_ENTRY:     s_apb_prdata = {17'd0, ecc_entry_reg};
      `MW_REG_FATAL_TAG:     s_apb_prdata = fatal_tag_reg;
      `MW_REG_FATAL_STATUS:  s_apb_prdata = {22'd0, fatal_status_reg};
      `MW_REG_CNT_LANE_SEL:  s_apb_prdata = {{(DW - `MW_CNT_SEL_W) {1'b0}}, lane_sel_reg};
      default: begin
        mapped       = cnt_hit;
        s_apb_prdata = cnt_rdata;
      end
    endcase
  end

  // Write control and settings
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      sleep_en_reg   <= 1'b0;
      irq_enable_reg <= 3'd0;
      axi_attr_reg   <= `MW_ATTR_RESET;
      timeout_reg    <= `MW_TIMEOUT_RESET;
      dring_base_reg <= 43'd0;
      cring_base_reg <= 43'd0;
      dring_size_reg <= {IW{1'b0}};
      cring_size_reg <= {IW{1'b0}};
      lane_sel_reg   <= {`MW_CNT_SEL_W{1'b0}};
    end else if (wr_en) begin
      case (offset)
        `MW_REG_CTRL: begin
          enable_reg   <= ctrl_merged[`MW_CTRL_ENABLE];
          sleep_en_reg <= ctrl_merged[`MW_CTRL_SLEEP_EN];
        end
        `MW_REG_IRQ_ENABLE: irq_enable_reg <= irq_en_merged[2:0];
        `MW_REG_AXI_ATTR:   axi_attr_reg <= attr_merged & ATTR_FIELDS;
        `MW_REG_TIMEOUT:    timeout_reg <= timeout_merged;
        `MW_REG_CNT_LANE_SEL: lane_sel_reg <= lane_sel_merged[`MW_CNT_SEL_W-1:0];
        `MW_REG_DRING_BASE_LO: begin
          if (ring_setup) dring_base_reg[31:5] <= dbase_lo_merged[31:5];
        end
        `MW_REG_DRING_BASE_HI: begin
          if (ring_setup) dring_base_reg[47:32] <= dbase_hi_merged[15:0];
        end
        `MW_REG_DRING_SIZE: begin
          if (ring_setup) dring_size_reg <= dsize_merged[IW-1:0];
        end
        `MW_REG_CRING_BASE_LO: begin
          if (ring_setup) cring_base_reg[31:5] <= cbase_lo_merged[31:5];
        end
        `MW_REG_CRING_BASE_HI: begin
          if (ring_setup) cring_base_reg[47:32] <= cbase_hi_merged[15:0];
        end
        `MW_REG_CRING_SIZE: begin
          if (ring_setup) cring_size_reg <= csize_merged[IW-1:0];
        end
        default: ;
      endcase
    end
  end

  // Hold injection requests until each buffer reports its injection done
  wire wr_inject = wr_en && (offset == `MW_REG_ECC_INJECT);

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_inject_reg  <= 4'd0;
      inject_bit0_reg <= {`MW_ECC_BIT_W{1'b0}};
      inject_bit1_reg <= {`MW_ECC_BIT_W{1'b0}};
      ecc_entry_reg   <= {`MW_ROW_W{1'b0}};
    end else begin
      if (wr_inject) begin
        ecc_inject_reg  <= inject_merged[3:0];
        inject_bit0_reg <= inject_merged[`MW_INJ_BIT0];
        inject_bit1_reg <= inject_merged[`MW_INJ_BIT1];
      end else begin
        if (xinject_done && !frozen) begin
          ecc_inject_reg[`MW_INJ_X_DOUBLE:`MW_INJ_X_SINGLE] <= 2'b00;
        end
        if (yinject_done && !frozen) begin
          ecc_inject_reg[`MW_INJ_Y_DOUBLE:`MW_INJ_Y_SINGLE] <= 2'b00;
        end
      end
      if (wr_en && (offset == `MW_REG_ECC_ENTRY)) begin
        ecc_entry_reg <= entry_merged[`MW_ROW_W-1:0];
      end
    end
  end

  // Count corrected words, saturating, after clearing the written ones
  // After a fatal stop only the clearing write changes the register.
  wire                     wr_ecc_status = wr_en && (offset == `MW_REG_ECC_STATUS);
  wire [             15:0] count_clear = wr_ecc_status ? ecc_clear[15:0] : 16'd0;
  wire [             15:0] count_kept = ecc_count_reg & ~count_clear;
  wire [`MW_ECC_CNT_W-1:0] xecc_add = frozen ? {`MW_ECC_CNT_W{1'b0}} : xecc_corr;
  wire [`MW_ECC_CNT_W-1:0] yecc_add = frozen ? {`MW_ECC_CNT_W{1'b0}} : yecc_corr;
  wire [             16:0] count_sum = {1'b0, count_kept} + {10'd0, xecc_add} + {10'd0, yecc_add};
  wire                     fail_clear = wr_ecc_status && ecc_clear[`MW_ECC_STAT_FAIL];

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_count_reg <= 16'd0;
      ecc_fail_reg  <= 1'b0;
    end else begin
      ecc_count_reg <= count_sum[16] ? 16'hFFFF : count_sum[15:0];
      ecc_fail_reg  <= (ecc_fail_reg && !fail_clear) || (!frozen && (xecc_err || yecc_err));
    end
  end

  // Advance ring indices
  // A size write restarts both indices of that ring at 0, so a ring can be
  // set up again without a reset.
  wire dsize_write = ring_setup && (offset == `MW_REG_DRING_SIZE);
  wire csize_write = ring_setup && (offset == `MW_REG_CRING_SIZE);
  wire [IW-1:0] dring_last = dring_size_reg - 1'b1;
  wire [IW-1:0] cring_last = cring_size_reg - 1'b1;

  always @(posedge clk) begin
    if (!rst_n || dsize_write) begin
      dring_prod_reg <= {IW{1'b0}};
      dring_cons_reg <= {IW{1'b0}};
    end else begin
      if (wr_en && (offset == `MW_REG_DRING_PROD)) dring_prod_reg <= dprod_merged[IW-1:0];
      if (cons_advance) begin
        dring_cons_reg <= (dring_cons_reg == dring_last) ? {IW{1'b0}} : dring_cons_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || csize_write) begin
      cring_wr_reg <= {IW{1'b0}};
      cring_rd_reg <= {IW{1'b0}};
    end else begin
      if (wr_en && (offset == `MW_REG_CRING_RD)) cring_rd_reg <= crd_merged[IW-1:0];
      if (wr_advance) begin
        cring_wr_reg <= (cring_wr_reg == cring_last) ? {IW{1'b0}} : cring_wr_reg + 1'b1;
      end
    end
  end

  // Update interrupt status
  // A hardware set wins over a write-one-to-clear in the same cycle.
  wire [2:0] irq_clear_bits = (wr_en && (offset == `MW_REG_IRQ_STATUS)) ? irq_clear[2:0] : 3'd0;
  wire [2:0] irq_status_next = (irq_status_reg & ~irq_clear_bits) | irq_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= 3'd0;
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // Capture status
  always @(posedge clk) begin
    if (!rst_n) begin
      last_status_reg  <= 8'd0;
      fatal_tag_reg    <= 32'd0;
      fatal_status_reg <= 10'd0;
    end else begin
      if (last_status_valid) last_status_reg <= last_status;
      if (fatal_set) begin
        fatal_tag_reg    <= fatal_tag;
        fatal_status_reg <= fatal_status;
      end
    end
  end

  // Count
  wire cnt_clear = wr_ctrl && ctrl_merged[`MW_CTRL_CNT_CLEAR];

  mw_cmd_cnt #(
      .LANES   (LANES),
      .RD_PORTS(RD_PORTS)
  ) u_cnt (
      .clk            (clk),
      .rst_n          (rst_n),
      .read_en        (access && !s_apb_pwrite),
      .offset         (offset),
      .clear          (cnt_clear),
      .hold           (frozen),
      .lane_sel       (lane_sel_reg),
      .rdata          (cnt_rdata),
      .hit            (cnt_hit),
      .job_done       (last_status_valid),
      .nnz_add_valid  (nnz_add_valid),
      .nnz_add        (nnz_add),
      .datapath_active(datapath_active),
      .rd_beats       (rd_beats),
      .wr_beat        (wr_beat),
      .xecc_corr      (xecc_corr),
      .yecc_corr      (yecc_corr),
      .xecc_uncorr    (xecc_uncorr),
      .yecc_uncorr    (yecc_uncorr),
      .lane_busy      (lane_busy),
      .lane_class     (lane_class)
  );

  // Drive outputs
  assign s_apb_pready     = rst_n && !accepted;
  assign s_apb_pslverr    = s_apb_psel && s_apb_penable && !mapped;
  assign irq              = irq_reg;
  assign ctrl_enable      = enable_reg;
  assign sleep_en         = sleep_en_reg;
  assign resume_write     = wr_ctrl && ctrl_merged[`MW_CTRL_RESUME] && s_apb_pstrb[0];
  assign dring_base       = {dring_base_reg, 5'd0};
  assign dring_prod       = dring_prod_reg;
  assign dring_cons       = dring_cons_reg;
  assign cring_base       = {cring_base_reg, 5'd0};
  assign cring_size       = cring_size_reg;
  assign cring_wr         = cring_wr_reg;
  assign cring_rd         = cring_rd_reg;
  assign axi_attr         = axi_attr_reg;
  assign timeout          = timeout_reg;
  assign ecc_inject       = ecc_inject_reg;
  assign ecc_inject_bit0  = inject_bit0_reg;
  assign ecc_inject_bit1  = inject_bit1_reg;
  assign ecc_inject_entry = ecc_entry_reg;

endmodule
