// x buffer lane queue and reorder buffer

`include "mw_defs.vh"

module mw_xbuf_lane #(
    parameter BANKS = 16,
    parameter ENTRY_W = 14,
    parameter QUEUE_DEPTH = 8,
    parameter ROB_DEPTH = 16,
    parameter BANK_W = $clog2(BANKS),
    parameter ROW_W = ENTRY_W - BANK_W
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      run,
    input  wire                      abort,
    // x request
    input  wire                      s_xreq_valid,
    output wire                      s_xreq_ready,
    // Bits above the tile index are checked to be zero, not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `MW_XADDR_W-1:0] s_xreq_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    // x return
    output wire                      m_xrsp_valid,
    input  wire                      m_xrsp_ready,
    output wire [      `MW_FP_W-1:0] m_xrsp_data,
    // candidates to the allocator
    output wire [               1:0] cand_valid,
    output wire [      2*BANK_W-1:0] cand_bank,
    output wire [       2*ROW_W-1:0] cand_row,
    input  wire [               1:0] grant,
    // registered bank outputs
    input  wire [BANKS*`MW_FP_W-1:0] bank_data,
    input  wire [         BANKS-1:0] bank_bad,
    output wire                      busy
);

  localparam QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam QINDEX_W = $clog2(QUEUE_DEPTH);
  localparam SLOT_W = $clog2(ROB_DEPTH);
  localparam RCOUNT_W = $clog2(ROB_DEPTH + 1);
  localparam STAGES = 4;

  integer                   k;
  integer                   c;
  integer                   t;
  integer                   candidate;

  // Unserved queue, oldest first
  reg     [    ENTRY_W-1:0] queue_addr_reg   [0:QUEUE_DEPTH-1];
  reg     [     SLOT_W-1:0] queue_slot_reg   [0:QUEUE_DEPTH-1];
  reg     [    ENTRY_W-1:0] queue_addr_next  [0:QUEUE_DEPTH-1];
  reg     [     SLOT_W-1:0] queue_slot_next  [0:QUEUE_DEPTH-1];
  reg     [   QCOUNT_W-1:0] queue_count_reg;
  reg     [   QCOUNT_W-1:0] queue_count_next;
  reg     [QUEUE_DEPTH-1:0] queue_load;

  // Reorder buffer
  reg     [   `MW_FP_W-1:0] rob_data_reg     [  0:ROB_DEPTH-1];
  reg     [  ROB_DEPTH-1:0] rob_valid_reg;
  reg     [     SLOT_W-1:0] rob_head_reg;
  reg     [     SLOT_W-1:0] rob_tail_reg;
  reg     [   RCOUNT_W-1:0] rob_count_reg;

  // Read pipeline, one entry per candidate
  reg     [            1:0] pipe_valid_reg   [     0:STAGES-1];
  reg     [   2*BANK_W-1:0] pipe_bank_reg    [     0:STAGES-1];
  reg     [   2*SLOT_W-1:0] pipe_slot_reg    [     0:STAGES-1];

  wire                      push;
  wire                      pop;
  wire    [            1:0] taken;
  wire    [            1:0] taken_count;
  reg                       pipe_busy;
  reg     [            1:0] landed_bad;

  assign s_xreq_ready = run && (abort || ((queue_count_reg < QUEUE_DEPTH) &&
                                          (rob_count_reg < ROB_DEPTH)));
  assign push = s_xreq_valid && s_xreq_ready && !abort;
  assign pop = m_xrsp_valid && m_xrsp_ready;

  // Present the two oldest unserved requests
  assign cand_valid[0] = (queue_count_reg != 0) && !abort;
  assign cand_valid[1] = (queue_count_reg > 1) && !abort;
  assign cand_bank = {queue_addr_reg[1][BANK_W-1:0], queue_addr_reg[0][BANK_W-1:0]};
  assign cand_row = {queue_addr_reg[1][ENTRY_W-1:BANK_W], queue_addr_reg[0][ENTRY_W-1:BANK_W]};

  assign taken = grant & cand_valid;
  assign taken_count = {1'b0, taken[0]} + {1'b0, taken[1]};

  // Remove granted entries and append the new request
  always @* begin
    for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin
      queue_addr_next[k] = queue_addr_reg[k];
      queue_slot_next[k] = queue_slot_reg[k];
    end
    for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin
      if (taken == 2'b11 && k + 2 < QUEUE_DEPTH) begin
        queue_addr_next[k] = queue_addr_reg[k+2];
        queue_slot_next[k] = queue_slot_reg[k+2];
      end else if (taken == 2'b01 && k + 1 < QUEUE_DEPTH) begin
        queue_addr_next[k] = queue_addr_reg[k+1];
        queue_slot_next[k] = queue_slot_reg[k+1];
      end else if (taken == 2'b10 && k >= 1 && k + 1 < QUEUE_DEPTH) begin
        queue_addr_next[k] = queue_addr_reg[k+1];
        queue_slot_next[k] = queue_slot_reg[k+1];
      end
    end
    queue_count_next = queue_count_reg - {{(QCOUNT_W - 2) {1'b0}}, taken_count};
    if (push) begin
      queue_addr_next[queue_count_next[QINDEX_W-1:0]] = s_xreq_addr[ENTRY_W-1:0];
      queue_slot_next[queue_count_next[QINDEX_W-1:0]] = rob_tail_reg;
      queue_count_next = queue_count_next + 1'b1;
    end
  end

  // Load only the entries that hold a request after the update
  always @* begin
    for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin
      queue_load[k] = (push || (taken != 2'b00)) && (k[QCOUNT_W-1:0] < queue_count_next);
    end
  end

  // Reset the queue entries, because the bank arbiters compare the two oldest
  // and the read pipeline takes their slots whether or not they are valid
  always @(posedge clk) begin
    for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin
      if (!rst_n) begin
        queue_addr_reg[k] <= {ENTRY_W{1'b0}};
        queue_slot_reg[k] <= {SLOT_W{1'b0}};
      end else if (queue_load[k]) begin
        queue_addr_reg[k] <= queue_addr_next[k];
        queue_slot_reg[k] <= queue_slot_next[k];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      queue_count_reg <= {QCOUNT_W{1'b0}};
    end else begin
      queue_count_reg <= queue_count_next;
    end
  end

  // Follow granted reads to the bank outputs
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      for (t = 0; t < STAGES; t = t + 1) begin
        pipe_valid_reg[t] <= 2'b00;
      end
    end else begin
      pipe_valid_reg[0] <= taken;
      for (t = 1; t < STAGES; t = t + 1) begin
        pipe_valid_reg[t] <= pipe_valid_reg[t-1];
      end
    end
  end

  // Reset the bank and slot tags, which index the bank flags and the reorder
  // buffer valids
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < STAGES; t = t + 1) begin
        pipe_bank_reg[t] <= {(2 * BANK_W) {1'b0}};
        pipe_slot_reg[t] <= {(2 * SLOT_W) {1'b0}};
      end
    end else begin
      if (taken != 2'b00) begin
        pipe_bank_reg[0] <= cand_bank;
        pipe_slot_reg[0] <= {queue_slot_reg[1], queue_slot_reg[0]};
      end
      for (t = 1; t < STAGES; t = t + 1) begin
        if (pipe_valid_reg[t-1] != 2'b00) begin
          pipe_bank_reg[t] <= pipe_bank_reg[t-1];
          pipe_slot_reg[t] <= pipe_slot_reg[t-1];
        end
      end
    end
  end

  // Hold back an uncorrectable word until the job is aborted
  always @* begin
    for (candidate = 0; candidate < 2; candidate = candidate + 1) begin
      landed_bad[candidate] = bank_bad[pipe_bank_reg[STAGES-1][candidate*BANK_W+:BANK_W]];
    end
  end

  // Write returned data into the reorder buffer
  always @(posedge clk) begin
    for (c = 0; c < 2; c = c + 1) begin
      if (pipe_valid_reg[STAGES-1][c]) begin
        rob_data_reg[pipe_slot_reg[STAGES-1][c*SLOT_W+:SLOT_W]] <=
            bank_data[pipe_bank_reg[STAGES-1][c*BANK_W+:BANK_W]*`MW_FP_W+:`MW_FP_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      rob_valid_reg <= {ROB_DEPTH{1'b0}};
      rob_head_reg  <= {SLOT_W{1'b0}};
      rob_tail_reg  <= {SLOT_W{1'b0}};
      rob_count_reg <= {RCOUNT_W{1'b0}};
    end else begin
      for (c = 0; c < 2; c = c + 1) begin
        if (pipe_valid_reg[STAGES-1][c] && !landed_bad[c]) begin
          rob_valid_reg[pipe_slot_reg[STAGES-1][c*SLOT_W+:SLOT_W]] <= 1'b1;
        end
      end
      if (pop) begin
        rob_valid_reg[rob_head_reg] <= 1'b0;
        rob_head_reg <= rob_head_reg + 1'b1;
      end
      if (push) begin
        rob_tail_reg <= rob_tail_reg + 1'b1;
      end
      rob_count_reg <= rob_count_reg + {{(RCOUNT_W - 1) {1'b0}}, push} -
          {{(RCOUNT_W - 1) {1'b0}}, pop};
    end
  end

  // Return in request order
  // Between returns the data holds the last word taken, so that the lane's
  // multiplier operand does not follow the reorder buffer's stale slots.
  reg [`MW_FP_W-1:0] rsp_hold_reg;

  always @(posedge clk) begin
    if (pop) begin
      rsp_hold_reg <= rob_data_reg[rob_head_reg];
    end
  end

  assign m_xrsp_valid = run && rob_valid_reg[rob_head_reg];
  assign m_xrsp_data  = m_xrsp_valid ? rob_data_reg[rob_head_reg] : rsp_hold_reg;

  always @* begin
    pipe_busy = 1'b0;
    for (t = 0; t < STAGES; t = t + 1) begin
      pipe_busy = pipe_busy || (pipe_valid_reg[t] != 2'b00);
    end
  end
  assign busy = (queue_count_reg != 0) || (rob_count_reg != 0) || pipe_busy;

endmodule
