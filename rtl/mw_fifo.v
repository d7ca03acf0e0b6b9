// Mweru-SpMV first-word fall-through FIFO.
//
// s_ready depends only on the fill count and m_valid only on the contents, so
// neither depends on the other side's valid or ready. flush is synchronous:
// in a cycle with flush high nothing is pushed or popped (s_ready and m_valid
// are low) and at the clock edge the FIFO becomes empty.
//
// Up to 4,096 bits of storage the FIFO is a register array read at the head
// pointer. Above that it is a mw_ram_1r1w of DEPTH words followed by a
// two-word output stage (ob0 is the head). A word goes straight into the
// output stage when the RAM holds nothing of the FIFO and the output stage
// has room once the read in flight lands; otherwise it is written to the
// RAM, and the RAM is read whenever the output stage has a free slot for the
// data one cycle later. The invariant (words in the output stage + reads in
// flight) <= 2 keeps one push and one pop per cycle without a bubble.
//
// With KNOWN_EMPTY set, m_data never shows a word that was not written: a
// register FIFO reads zero while it is empty, and a RAM FIFO resets ob0.

module mw_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter KNOWN_EMPTY = 0
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count,
    input  wire                       flush
);

  localparam CW = $clog2(DEPTH + 1);
  localparam PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_32 = DEPTH;
  localparam [31:0] LAST_32 = DEPTH - 1;
  localparam [CW-1:0] DEPTH_C = DEPTH_32[CW-1:0];
  localparam [PW-1:0] LAST_P = LAST_32[PW-1:0];
  localparam USE_RAM = (WIDTH * DEPTH > 4096) ? 1 : 0;

  reg  [CW-1:0] cnt;
  wire          push = s_valid && s_ready;
  wire          pop = m_valid && m_ready;

  assign s_ready = (cnt != DEPTH_C) && !flush;
  assign count   = cnt;

  always @(posedge clk) begin
    if (!rst_n || flush) cnt <= {CW{1'b0}};
    else if (push && !pop) cnt <= cnt + 1'b1;
    else if (pop && !push) cnt <= cnt - 1'b1;
  end

  generate
    if (USE_RAM == 0) begin : g_reg
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [PW-1:0] wr_ptr, rd_ptr;

      assign m_valid = (cnt != {CW{1'b0}}) && !flush;

      // Zero the output of an empty FIFO for readers that decode it before m_valid
      // Resetting the entries instead would cost WIDTH * DEPTH flops.
      assign m_data  = (KNOWN_EMPTY != 0 && cnt == {CW{1'b0}}) ? {WIDTH{1'b0}} : mem[rd_ptr];

      always @(posedge clk) begin
        if (push) mem[wr_ptr] <= s_data;
      end

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          wr_ptr <= {PW{1'b0}};
          rd_ptr <= {PW{1'b0}};
        end else begin
          if (push) wr_ptr <= (wr_ptr == LAST_P) ? {PW{1'b0}} : wr_ptr + 1'b1;
          if (pop) rd_ptr <= (rd_ptr == LAST_P) ? {PW{1'b0}} : rd_ptr + 1'b1;
        end
      end
    end else begin : g_ram
      reg [PW-1:0] wr_ptr, rd_ptr;  // RAM write and read addresses
      reg [CW-1:0] ram_cnt;  // words in the RAM not yet read
      reg [1:0] ob_cnt;  // words in the output stage
      reg pend;  // RAM read issued last cycle, data on ram_rdata
      reg [WIDTH-1:0] ob0, ob1;
      wire [WIDTH-1:0] ram_rdata;

      // Output stage occupancy after this cycle's pop, counting the read
      // in flight: 0, 1 or 2.
      wire [1:0] occ = ob_cnt - {1'b0, pop} + {1'b0, pend};
      wire room = (occ != 2'd2);
      wire ram_has = (ram_cnt != {CW{1'b0}});
      wire issue = ram_has && room && !flush;
      wire byp = push && !ram_has && room;
      wire ram_wr = push && !byp;
      // Output stage slots after the pop; words land in order: the RAM word
      // in flight first, then the bypassed word.
      wire [1:0] keep = ob_cnt - {1'b0, pop};
      wire [WIDTH-1:0] first_in = pend ? ram_rdata : s_data;
      wire in_any = pend || byp;
      wire in_two = pend && byp;

      assign m_valid = (ob_cnt != 2'd0) && !flush;
      assign m_data  = ob0;

      mw_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .wen  (ram_wr),
          .waddr(wr_ptr),
          .wdata(s_data),
          .ren  (issue),
          .raddr(rd_ptr),
          .rdata(ram_rdata),
          .sleep(1'b0)
      );

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          wr_ptr  <= {PW{1'b0}};
          rd_ptr  <= {PW{1'b0}};
          ram_cnt <= {CW{1'b0}};
          ob_cnt  <= 2'd0;
          pend    <= 1'b0;
        end else begin
          if (ram_wr) wr_ptr <= (wr_ptr == LAST_P) ? {PW{1'b0}} : wr_ptr + 1'b1;
          if (issue) rd_ptr <= (rd_ptr == LAST_P) ? {PW{1'b0}} : rd_ptr + 1'b1;
          if (ram_wr && !issue) ram_cnt <= ram_cnt + 1'b1;
          else if (issue && !ram_wr) ram_cnt <= ram_cnt - 1'b1;
          ob_cnt <= keep + {1'b0, pend} + {1'b0, byp};
          pend   <= issue;
        end
      end

      // Output stage data, enabled only when a slot takes a new word.
      always @(posedge clk) begin
        if (KNOWN_EMPTY != 0 && !rst_n) begin
          ob0 <= {WIDTH{1'b0}};
        end else begin
          case (keep)
            2'd0: if (in_any) ob0 <= first_in;
            2'd1: if (pop) ob0 <= ob1;
            default: ;
          endcase
        end
      end

      always @(posedge clk) begin
        case (keep)
          2'd0: if (in_two) ob1 <= s_data;
          2'd1: if (in_any) ob1 <= first_in;
          default: ;
        endcase
      end
    end
  endgenerate

endmodule
