// y buffer bench harness

  // Set LANES, TILE_ENTRIES, RW, FW and JOB_FMT in the including module
  logic                 clk;
  logic                 rst_n;
  logic                 ytile_valid;
  logic                 ytile_ready;
  logic [       RW-1:0] ytile_rows;
  logic [         47:0] ytile_addr;
  logic [         31:0] ytile_cols;
  logic                 ytile_issued;
  logic [    LANES-1:0] upd_valid;
  logic [    LANES-1:0] upd_ready;
  logic [ LANES*FW-1:0] upd_data;
  logic [ LANES*RW-1:0] upd_row;
  logic [    LANES-1:0] upd_tile_end;
  logic                 rmark_valid;
  logic                 rmark_ready;
  logic [       RW-1:0] rmark_upto;
  logic [    LANES-1:0] rmark_set;
  logic [ LANES*RW-1:0] rmark_row;
  logic                 rmark_final;
  logic                 yold_req_valid;
  logic [         47:0] yold_req_addr;
  logic [          3:0] yold_req_beats;
  logic                 yold_rsp_ready;
  logic                 wb_valid;
  logic [         47:0] wb_addr;
  logic [          2:0] wb_len;
  logic                 wb_last_of_job;
  logic                 wbd_valid;
  logic [        255:0] wbd_data;
  logic [         31:0] wbd_strb;
  logic                 wbd_last;
  logic [          1:0] ecc_inject;
  logic [          6:0] ecc_inject_bit0;
  logic [          6:0] ecc_inject_bit1;
  logic [       RW-1:0] ecc_inject_entry;
  logic                 inject_done;
  logic [          5:0] ecc_corr;
  logic [          5:0] ecc_uncorr;
  logic                 ecc_err_valid;
  logic [       RW-1:0] ecc_err_entry;
  logic                 abort;
  logic                 idle;
  logic                 sleep_en;
  logic                 job_start;

  mw_ybuf #(
      .LANES       (LANES),
      .TILE_ENTRIES(TILE_ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_ytile_valid   (ytile_valid),
      .s_ytile_ready   (ytile_ready),
      .s_ytile_rows    (ytile_rows),
      .s_ytile_addr    (ytile_addr),
      .s_ytile_cols    (ytile_cols),
      .s_ytile_last_job(1'b1),
      .m_ytile_issued  (ytile_issued),
      .sleep_en        (sleep_en),
      .job_start       (job_start),
      .s_upd_valid     (upd_valid),
      .s_upd_ready     (upd_ready),
      .s_upd_data      (upd_data),
      .s_upd_row       (upd_row),
      .s_upd_tile_end  (upd_tile_end),
      .s_rmark_valid   (rmark_valid),
      .s_rmark_ready   (rmark_ready),
      .s_rmark_upto    (rmark_upto),
      .s_rmark_set     (rmark_set),
      .s_rmark_row     (rmark_row),
      .s_rmark_final   (rmark_final),
      .m_yold_req_valid(yold_req_valid),
      .m_yold_req_ready(1'b1),
      .m_yold_req_addr (yold_req_addr),
      .m_yold_req_beats(yold_req_beats),
      .s_yold_rsp_valid(1'b0),
      .s_yold_rsp_ready(yold_rsp_ready),
      .s_yold_rsp_data (256'd0),
      .s_yold_rsp_err  (1'b0),
      .m_wb_valid      (wb_valid),
      .m_wb_ready      (1'b1),
      .m_wb_addr       (wb_addr),
      .m_wb_len        (wb_len),
      .m_wb_last_of_job(wb_last_of_job),
      .m_wbd_valid     (wbd_valid),
      .m_wbd_ready     (1'b1),
      .m_wbd_data      (wbd_data),
      .m_wbd_strb      (wbd_strb),
      .m_wbd_last      (wbd_last),
      .ecc_inject      (ecc_inject),
      .ecc_inject_bit0 (ecc_inject_bit0),
      .ecc_inject_bit1 (ecc_inject_bit1),
      .ecc_inject_entry(ecc_inject_entry),
      .m_inject_done   (inject_done),
      .m_ecc_corr      (ecc_corr),
      .m_ecc_uncorr    (ecc_uncorr),
      .m_ecc_err_valid (ecc_err_valid),
      .m_ecc_err_entry (ecc_err_entry),
      .job_prec        (`MW_PREC_B64),
      .job_fmt         (JOB_FMT),
      .job_alpha       (64'h3FF0_0000_0000_0000),
      .job_beta        (64'h0),
      .job_id          (2'd0),
      .abort           (abort),
      .idle            (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors = 0;
  int cycle = 0;
  logic [FW-1:0] memory[int];
  logic [47:0] beat_addr;

  // Collect the written rows
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (wb_valid) beat_addr <= wb_addr;
      if (wbd_valid) begin
        for (int slot = 0; slot < 4; slot++) begin
          if (wbd_strb[slot*8]) memory[int'(beat_addr)+8*slot] = wbd_data[slot*64+:64];
        end
        beat_addr <= beat_addr + 32;
      end
    end
  end

  // Hold every input idle through four reset cycles
  task automatic reset_bench();
    rst_n = 1'b0;
    abort = 1'b0;
    sleep_en = 1'b0;
    job_start = 1'b0;
    ytile_valid = 1'b0;
    upd_valid = '0;
    upd_tile_end = '0;
    upd_row = '0;
    upd_data = '0;
    rmark_valid = 1'b0;
    rmark_set = '0;
    rmark_row = '0;
    ecc_inject = 2'b00;
    ecc_inject_bit0 = '0;
    ecc_inject_bit1 = '0;
    ecc_inject_entry = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Offer one row tile and wait for its handshake
  task automatic start_tile(int rows, int cols, int addr);
    @(negedge clk);
    ytile_valid = 1'b1;
    ytile_rows  = RW'(rows);
    ytile_cols  = cols;
    ytile_addr  = 48'(addr);
    #1;
    while (!ytile_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 ytile_valid = 1'b0;
  endtask

  // Offer one row mark from one lane
  task automatic send_mark(int lane, int row, int upto, bit final_mark);
    @(negedge clk);
    rmark_valid = 1'b1;
    rmark_set = '0;
    rmark_set[lane] = 1'b1;
    rmark_row[lane*RW+:RW] = RW'(row);
    rmark_upto = RW'(upto);
    rmark_final = final_mark;
    #1;
    while (!rmark_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 rmark_valid = 1'b0;
  endtask

  // Report the verdict and stop
  task automatic finish_bench(string name);
    $display("%s: finished at cycle %0d", name, cycle);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  endtask

  // Stop a hung run
  initial begin
    #2000000;
    $display("FAIL: timeout");
    $finish;
  end
