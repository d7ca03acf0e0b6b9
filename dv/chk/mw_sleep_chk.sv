// Mweru-SpMV bank sleep checker

module mw_sleep_chk (
    input logic clk,
    input logic rst_n,
    input logic job_fire,
    input logic sleep_en,
    input logic x_asleep,
    input logic y_asleep
);

  // Sample SLEEP_EN at the job handshake, as the interface specifies
  logic sampled_reg;
  logic clear_held_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled_reg    <= 1'b0;
      clear_held_reg <= 1'b0;
    end else begin
      if (job_fire) sampled_reg <= sleep_en;
      clear_held_reg <= !sampled_reg;
    end
  end

  // Check from the second cycle after the start, when the buffers' sleep registers have turned
  wire clear_settled = clear_held_reg && !sampled_reg;

  a_x_awake_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_settled |-> !x_asleep)
  else $error("mw_sleep_chk %m: x macro asleep with SLEEP_EN sampled clear");

  a_y_awake_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_settled |-> !y_asleep)
  else $error("mw_sleep_chk %m: y macro asleep with SLEEP_EN sampled clear");

endmodule

bind mw_spmv_top mw_sleep_chk u_mw_sleep_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .job_fire(job_valid && job_ready),
    .sleep_en(sleep_en),
    .x_asleep(|u_xbuf.sleep_reg),
    .y_asleep(|u_ybuf.u_store.sleep_reg)
);
