// Bound checker of mw_ram_sp: no access while asleep, address in range, and
// read data against a shadow copy of the words written (checked in the cycle
// after the read, for words written since time zero).

module mw_ram_sp_chk #(
    parameter int WIDTH = 72,
    parameter int DEPTH = 1024
) (
    input logic                                         clk,
    input logic                                         en,
    input logic                                         we,
    input logic [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input logic [                            WIDTH-1:0] wdata,
    input logic [                            WIDTH-1:0] rdata,
    input logic                                         sleep
);

  a_no_access_asleep :
  assert property (@(posedge clk) !(en && sleep))
  else $error("mw_ram_sp_chk %m: access while asleep");
  a_addr_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
  else $error("mw_ram_sp_chk %m: address %0d out of range", addr);

  // Track written words in an associative array, which starts empty under
  // any initial-state randomization
  logic [WIDTH-1:0] shadow     [int];
  logic             rd_q;
  logic             rd_known_q;
  logic [WIDTH-1:0] rd_exp_q;

  always @(posedge clk) begin
    rd_q <= 1'b0;
    if (en && !sleep && int'(addr) < DEPTH) begin
      if (we) begin
        shadow[int'(addr)] = wdata;
      end else begin
        rd_q       <= 1'b1;
        rd_known_q <= shadow.exists(int'(addr));
        rd_exp_q   <= shadow.exists(int'(addr)) ? shadow[int'(addr)] : '0;
      end
    end
    if (rd_q && rd_known_q) begin
      a_rdata :
      assert (rdata == rd_exp_q)
      else $error("mw_ram_sp_chk %m: read %h, expected %h", rdata, rd_exp_q);
    end
  end

endmodule

bind mw_ram_sp mw_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_mw_ram_sp_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata),
    .sleep(sleep)
);
