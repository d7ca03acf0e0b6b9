// Top-level gate-level bench

`timescale 1ns / 1ps

module tb_gate_top;

  parameter RD_PORTS = 2;
  parameter RESET_CYCLES = 8;
  parameter READ_LATENCY = 24;
  parameter WRITE_LATENCY = 8;
  parameter WATCHDOG_CYCLES = 3000;
  parameter REPORT_CYCLES = 250;
  parameter MAX_BEATS = 4096;
  parameter MAX_ROWS = 1024;
  parameter QUEUE_DEPTH = 64;
  parameter ERROR_LIMIT = 20;

  localparam ADDR_W = 48;
  localparam DATA_W = 256;
  localparam STRB_W = 32;
  localparam ID_W = 4;
  localparam LEN_W = 8;
  localparam APB_ADDR_W = 12;
  localparam APB_DATA_W = 32;
  localparam BEAT_BYTES = 32;
  localparam RECORD_BYTES = 32;
  localparam CONTROL_COUNT = 11 + 3 * RD_PORTS;

  localparam REG_ID = 12'h000;
  localparam REG_BUILD = 12'h004;
  localparam REG_CTRL = 12'h008;
  localparam REG_STATUS = 12'h00C;
  localparam REG_IRQ_STATUS = 12'h010;
  localparam REG_IRQ_ENABLE = 12'h014;
  localparam REG_DRING_BASE_LO = 12'h018;
  localparam REG_DRING_BASE_HI = 12'h01C;
  localparam REG_DRING_SIZE = 12'h020;
  localparam REG_DRING_PROD = 12'h024;
  localparam REG_DRING_CONS = 12'h028;
  localparam REG_CRING_BASE_LO = 12'h02C;
  localparam REG_CRING_BASE_HI = 12'h030;
  localparam REG_CRING_SIZE = 12'h034;
  localparam REG_CRING_WR = 12'h038;
  localparam REG_CNT_JOBS = 12'h060;
  localparam REG_CNT_NNZ_LO = 12'h064;

  localparam ID_VALUE = 32'h4D570101;
  localparam BUILD_VALUE = 32'h000C0204;
  localparam CTRL_ENABLE = 32'h1;
  localparam IRQ_ALL = 32'h7;
  localparam IRQ_DONE = 32'h1;
  localparam AXI_SIZE_BEAT = 3'd5;
  localparam AXI_BURST_INCR = 2'd1;
  localparam AXI_CACHE_RESET = 4'h3;

  localparam CLOCK_HALF = 1.25;

  // Ports of the design
  reg                        clk;
  reg                        rst_n;
  reg                        test_en;
  reg                        qreq_n;

  reg                        s_apb_psel;
  reg                        s_apb_penable;
  reg                        s_apb_pwrite;
  reg  [     APB_ADDR_W-1:0] s_apb_paddr;
  reg  [     APB_DATA_W-1:0] s_apb_pwdata;
  reg  [                3:0] s_apb_pstrb;
  reg  [                2:0] s_apb_pprot;
  wire [     APB_DATA_W-1:0] s_apb_prdata;
  wire                       s_apb_pready;
  wire                       s_apb_pslverr;

  wire [       RD_PORTS-1:0] m_axi_rd_arvalid;
  reg  [       RD_PORTS-1:0] m_axi_rd_arready;
  wire [RD_PORTS*ADDR_W-1:0] m_axi_rd_araddr;
  wire [ RD_PORTS*LEN_W-1:0] m_axi_rd_arlen;
  wire [     RD_PORTS*3-1:0] m_axi_rd_arsize;
  wire [     RD_PORTS*2-1:0] m_axi_rd_arburst;
  wire [  RD_PORTS*ID_W-1:0] m_axi_rd_arid;
  wire [     RD_PORTS*4-1:0] m_axi_rd_arcache;
  wire [     RD_PORTS*3-1:0] m_axi_rd_arprot;
  wire [       RD_PORTS-1:0] m_axi_rd_arlock;
  wire [     RD_PORTS*4-1:0] m_axi_rd_arqos;
  reg  [       RD_PORTS-1:0] m_axi_rd_rvalid;
  wire [       RD_PORTS-1:0] m_axi_rd_rready;
  reg  [RD_PORTS*DATA_W-1:0] m_axi_rd_rdata;
  reg  [     RD_PORTS*2-1:0] m_axi_rd_rresp;
  reg  [       RD_PORTS-1:0] m_axi_rd_rlast;
  reg  [  RD_PORTS*ID_W-1:0] m_axi_rd_rid;

  wire                       m_axi_wr_awvalid;
  reg                        m_axi_wr_awready;
  wire [         ADDR_W-1:0] m_axi_wr_awaddr;
  wire [          LEN_W-1:0] m_axi_wr_awlen;
  wire [                2:0] m_axi_wr_awsize;
  wire [                1:0] m_axi_wr_awburst;
  wire [           ID_W-1:0] m_axi_wr_awid;
  wire [                3:0] m_axi_wr_awcache;
  wire [                2:0] m_axi_wr_awprot;
  wire                       m_axi_wr_awlock;
  wire [                3:0] m_axi_wr_awqos;
  wire                       m_axi_wr_wvalid;
  reg                        m_axi_wr_wready;
  wire [         DATA_W-1:0] m_axi_wr_wdata;
  wire [         STRB_W-1:0] m_axi_wr_wstrb;
  wire                       m_axi_wr_wlast;
  reg                        m_axi_wr_bvalid;
  wire                       m_axi_wr_bready;
  reg  [                1:0] m_axi_wr_bresp;
  reg  [           ID_W-1:0] m_axi_wr_bid;

  wire                       irq;
  wire                       qaccept_n;
  wire                       qdeny;
  wire                       qactive;

  mw_spmv_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (test_en),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .m_axi_rd_arvalid(m_axi_rd_arvalid),
      .m_axi_rd_arready(m_axi_rd_arready),
      .m_axi_rd_araddr (m_axi_rd_araddr),
      .m_axi_rd_arlen  (m_axi_rd_arlen),
      .m_axi_rd_arsize (m_axi_rd_arsize),
      .m_axi_rd_arburst(m_axi_rd_arburst),
      .m_axi_rd_arid   (m_axi_rd_arid),
      .m_axi_rd_arcache(m_axi_rd_arcache),
      .m_axi_rd_arprot (m_axi_rd_arprot),
      .m_axi_rd_arlock (m_axi_rd_arlock),
      .m_axi_rd_arqos  (m_axi_rd_arqos),
      .m_axi_rd_rvalid (m_axi_rd_rvalid),
      .m_axi_rd_rready (m_axi_rd_rready),
      .m_axi_rd_rdata  (m_axi_rd_rdata),
      .m_axi_rd_rresp  (m_axi_rd_rresp),
      .m_axi_rd_rlast  (m_axi_rd_rlast),
      .m_axi_rd_rid    (m_axi_rd_rid),
      .m_axi_wr_awvalid(m_axi_wr_awvalid),
      .m_axi_wr_awready(m_axi_wr_awready),
      .m_axi_wr_awaddr (m_axi_wr_awaddr),
      .m_axi_wr_awlen  (m_axi_wr_awlen),
      .m_axi_wr_awsize (m_axi_wr_awsize),
      .m_axi_wr_awburst(m_axi_wr_awburst),
      .m_axi_wr_awid   (m_axi_wr_awid),
      .m_axi_wr_awcache(m_axi_wr_awcache),
      .m_axi_wr_awprot (m_axi_wr_awprot),
      .m_axi_wr_awlock (m_axi_wr_awlock),
      .m_axi_wr_awqos  (m_axi_wr_awqos),
      .m_axi_wr_wvalid (m_axi_wr_wvalid),
      .m_axi_wr_wready (m_axi_wr_wready),
      .m_axi_wr_wdata  (m_axi_wr_wdata),
      .m_axi_wr_wstrb  (m_axi_wr_wstrb),
      .m_axi_wr_wlast  (m_axi_wr_wlast),
      .m_axi_wr_bvalid (m_axi_wr_bvalid),
      .m_axi_wr_bready (m_axi_wr_bready),
      .m_axi_wr_bresp  (m_axi_wr_bresp),
      .m_axi_wr_bid    (m_axi_wr_bid),
      .irq             (irq),
      .qreq_n          (qreq_n),
      .qaccept_n       (qaccept_n),
      .qdeny           (qdeny),
      .qactive         (qactive)
  );

  // Case inputs
  reg     [         ADDR_W-1:0] mem_addr       [           0:MAX_BEATS-1];
  reg     [         DATA_W-1:0] mem_data       [           0:MAX_BEATS-1];
  reg     [               63:0] y_expect       [            0:MAX_ROWS-1];
  reg     [               63:0] setup          [                    0:11];
  reg     [             1023:0] case_dir;
  reg     [             1023:0] file_path;

  integer                       beats;
  reg     [         ADDR_W-1:0] dring_base;
  reg     [               15:0] dring_size;
  reg     [         ADDR_W-1:0] cring_base;
  reg     [               15:0] cring_size;
  reg     [         ADDR_W-1:0] y_addr;
  integer                       rows;
  integer                       element_bytes;
  reg     [               31:0] tag;
  reg     [               63:0] nnz;
  reg     [               63:0] record_word0;
  reg                           reset_only;
  reg                           verbose;
  reg                           reset_unknown;

  // Outputs as seen in the middle of the cycle
  reg     [     APB_DATA_W-1:0] prdata_seen;
  reg                           pready_seen;
  reg                           pslverr_seen;
  reg     [       RD_PORTS-1:0] arvalid_seen;
  reg     [RD_PORTS*ADDR_W-1:0] araddr_seen;
  reg     [ RD_PORTS*LEN_W-1:0] arlen_seen;
  reg     [     RD_PORTS*3-1:0] arsize_seen;
  reg     [     RD_PORTS*2-1:0] arburst_seen;
  reg     [  RD_PORTS*ID_W-1:0] arid_seen;
  reg     [     RD_PORTS*4-1:0] arcache_seen;
  reg     [     RD_PORTS*3-1:0] arprot_seen;
  reg     [       RD_PORTS-1:0] arlock_seen;
  reg     [     RD_PORTS*4-1:0] arqos_seen;
  reg     [       RD_PORTS-1:0] rready_seen;
  reg                           awvalid_seen;
  reg     [         ADDR_W-1:0] awaddr_seen;
  reg     [          LEN_W-1:0] awlen_seen;
  reg     [                2:0] awsize_seen;
  reg     [                1:0] awburst_seen;
  reg     [           ID_W-1:0] awid_seen;
  reg     [                3:0] awcache_seen;
  reg     [                2:0] awprot_seen;
  reg                           awlock_seen;
  reg     [                3:0] awqos_seen;
  reg                           wvalid_seen;
  reg     [         DATA_W-1:0] wdata_seen;
  reg     [         STRB_W-1:0] wstrb_seen;
  reg                           wlast_seen;
  reg                           bready_seen;
  reg                           irq_seen;
  reg     [  CONTROL_COUNT-1:0] control_seen;
  reg     [  CONTROL_COUNT-1:0] unknown_seen;

  // Bench state
  integer                       cycle;
  integer                       errors;
  integer                       unknown_cycles;
  integer                       unmapped_beats;
  integer                       ar_count;
  integer                       r_count;
  integer                       aw_count;
  integer                       w_count;
  integer                       b_count;
  integer                       record_bytes;
  reg                           running;
  reg                           finished;

  reg     [         ADDR_W-1:0] rd_queue_addr  [0:RD_PORTS*QUEUE_DEPTH-1];
  reg     [          LEN_W-1:0] rd_queue_len   [0:RD_PORTS*QUEUE_DEPTH-1];
  integer                       rd_queue_due   [0:RD_PORTS*QUEUE_DEPTH-1];
  integer                       rd_head        [            0:RD_PORTS-1];
  integer                       rd_tail        [            0:RD_PORTS-1];
  integer                       rd_beat        [            0:RD_PORTS-1];

  reg     [         ADDR_W-1:0] aw_queue_addr  [         0:QUEUE_DEPTH-1];
  reg     [          LEN_W-1:0] aw_queue_len   [         0:QUEUE_DEPTH-1];
  integer                       aw_head;
  integer                       aw_tail;
  integer                       w_beat;
  integer                       b_queue_due    [         0:QUEUE_DEPTH-1];
  integer                       b_head;
  integer                       b_tail;

  reg     [                7:0] y_got          [          0:MAX_ROWS*8-1];
  reg                           y_written      [          0:MAX_ROWS*8-1];
  reg     [                7:0] record_got     [        0:RECORD_BYTES-1];
  reg                           record_written [        0:RECORD_BYTES-1];

  integer                       port;
  integer                       index;
  integer                       slot;
  integer                       byte_index;
  integer                       missing;
  reg     [         ADDR_W-1:0] byte_addr;
  reg     [         ADDR_W-1:0] burst_addr;
  reg     [               31:0] read_value;
  reg     [               63:0] got_word;
  reg     [               63:0] want_word;

  initial clk = 1'b0;
  always #(CLOCK_HALF) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Sample outputs at the falling edge
  // Zero-delay cells update their outputs in the same time step as the rising edge,
  // so the bench reads them half a cycle later and drives its inputs with nonblocking
  // assignments at the rising edge.
  always @(negedge clk) begin
    prdata_seen = s_apb_prdata;
    pready_seen = s_apb_pready;
    pslverr_seen = s_apb_pslverr;
    arvalid_seen = m_axi_rd_arvalid;
    araddr_seen = m_axi_rd_araddr;
    arlen_seen = m_axi_rd_arlen;
    arsize_seen = m_axi_rd_arsize;
    arburst_seen = m_axi_rd_arburst;
    arid_seen = m_axi_rd_arid;
    arcache_seen = m_axi_rd_arcache;
    arprot_seen = m_axi_rd_arprot;
    arlock_seen = m_axi_rd_arlock;
    arqos_seen = m_axi_rd_arqos;
    rready_seen = m_axi_rd_rready;
    awvalid_seen = m_axi_wr_awvalid;
    awaddr_seen = m_axi_wr_awaddr;
    awlen_seen = m_axi_wr_awlen;
    awsize_seen = m_axi_wr_awsize;
    awburst_seen = m_axi_wr_awburst;
    awid_seen = m_axi_wr_awid;
    awcache_seen = m_axi_wr_awcache;
    awprot_seen = m_axi_wr_awprot;
    awlock_seen = m_axi_wr_awlock;
    awqos_seen = m_axi_wr_awqos;
    wvalid_seen = m_axi_wr_wvalid;
    wdata_seen = m_axi_wr_wdata;
    wstrb_seen = m_axi_wr_wstrb;
    wlast_seen = m_axi_wr_wlast;
    bready_seen = m_axi_wr_bready;
    irq_seen = irq;
    control_seen = {
      s_apb_pready,
      s_apb_pslverr,
      m_axi_rd_arvalid,
      m_axi_rd_arlock,
      m_axi_rd_rready,
      m_axi_wr_awvalid,
      m_axi_wr_awlock,
      m_axi_wr_wvalid,
      m_axi_wr_wlast,
      m_axi_wr_bready,
      irq,
      qaccept_n,
      qdeny,
      qactive
    };
  end

  function [8*24-1:0] control_name;
    input integer position;
    integer offset;
    begin
      offset = CONTROL_COUNT - 1 - position;
      if (offset == 0) control_name = "s_apb_pready";
      else if (offset == 1) control_name = "s_apb_pslverr";
      else if (offset < 2 + RD_PORTS) control_name = "m_axi_rd_arvalid";
      else if (offset < 2 + 2 * RD_PORTS) control_name = "m_axi_rd_arlock";
      else if (offset < 2 + 3 * RD_PORTS) control_name = "m_axi_rd_rready";
      else if (offset == 2 + 3 * RD_PORTS) control_name = "m_axi_wr_awvalid";
      else if (offset == 3 + 3 * RD_PORTS) control_name = "m_axi_wr_awlock";
      else if (offset == 4 + 3 * RD_PORTS) control_name = "m_axi_wr_wvalid";
      else if (offset == 5 + 3 * RD_PORTS) control_name = "m_axi_wr_wlast";
      else if (offset == 6 + 3 * RD_PORTS) control_name = "m_axi_wr_bready";
      else if (offset == 7 + 3 * RD_PORTS) control_name = "irq";
      else if (offset == 8 + 3 * RD_PORTS) control_name = "qaccept_n";
      else if (offset == 9 + 3 * RD_PORTS) control_name = "qdeny";
      else control_name = "qactive";
    end
  endfunction

  // Bit of a per-port control within its bus, or -1 for a one-bit port
  function integer control_bit;
    input integer position;
    integer offset;
    begin
      offset = CONTROL_COUNT - 1 - position;
      if (offset >= 2 && offset < 2 + 3 * RD_PORTS)
        control_bit = RD_PORTS - 1 - (offset - 2) % RD_PORTS;
      else control_bit = -1;
    end
  endfunction

  task report_unknown;
    input [8*40-1:0] when;
    begin
      for (index = CONTROL_COUNT - 1; index >= 0; index = index - 1) begin
        if (control_seen[index] !== 1'b0 && control_seen[index] !== 1'b1 && !unknown_seen[index]) begin
          unknown_seen[index] = 1'b1;
          if (control_bit(index) < 0)
            $display(
                "gate-top: %0s, %0s is %b at cycle %0d",
                when,
                control_name(
                    index
                ),
                control_seen[index],
                cycle
            );
          else
            $display(
                "gate-top: %0s, %0s[%0d] is %b at cycle %0d",
                when,
                control_name(
                    index
                ),
                control_bit(
                    index
                ),
                control_seen[index],
                cycle
            );
        end
      end
    end
  endtask

  task note_error;
    begin
      errors = errors + 1;
      if (errors == ERROR_LIMIT) begin
        $display("gate-top: FAIL, %0d errors, stopping at cycle %0d", errors, cycle);
        $finish;
      end
    end
  endtask

  // Find a beat of the image, zero outside it
  function [DATA_W-1:0] memory_beat;
    input [ADDR_W-1:0] address;
    integer low;
    integer high;
    integer middle;
    begin
      low = 0;
      high = beats - 1;
      memory_beat = {DATA_W{1'b0}};
      while (low <= high) begin
        middle = (low + high) / 2;
        if (mem_addr[middle] == address) begin
          memory_beat = mem_data[middle];
          low = high + 1;
        end else if (mem_addr[middle] < address) begin
          low = middle + 1;
        end else begin
          high = middle - 1;
        end
      end
    end
  endfunction

  function beat_mapped;
    input [ADDR_W-1:0] address;
    integer position;
    begin
      beat_mapped = 1'b0;
      for (position = 0; position < beats; position = position + 1)
      if (mem_addr[position] == address) beat_mapped = 1'b1;
    end
  endfunction

  // Load the case
  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("gate-top: FAIL, no +case folder given");
      $finish;
    end
    reset_only = $test$plusargs("reset_only");
    verbose    = $test$plusargs("verbose");
    $sformat(file_path, "%0s/setup.hex", case_dir);
    $readmemh(file_path, setup);
    beats         = setup[0];
    dring_base    = setup[1];
    dring_size    = setup[2];
    cring_base    = setup[3];
    cring_size    = setup[4];
    y_addr        = setup[5];
    rows          = setup[6];
    element_bytes = setup[7];
    tag           = setup[8];
    nnz           = setup[10];
    record_word0  = setup[11];
    if (^setup[11] === 1'bx || beats < 1 || beats > MAX_BEATS || rows < 1 || rows > MAX_ROWS) begin
      $display("gate-top: FAIL, cannot read the case from %0s", case_dir);
      $finish;
    end
    $sformat(file_path, "%0s/mem_addr.hex", case_dir);
    $readmemh(file_path, mem_addr, 0, beats - 1);
    $sformat(file_path, "%0s/mem_data.hex", case_dir);
    $readmemh(file_path, mem_data, 0, beats - 1);
    $sformat(file_path, "%0s/y_expect.hex", case_dir);
    $readmemh(file_path, y_expect, 0, rows - 1);
    if (^mem_data[beats-1] === 1'bx || ^y_expect[rows-1] === 1'bx) begin
      $display("gate-top: FAIL, the memory image or the expected y is short");
      $finish;
    end
    $display("gate-top: case of %0d beats, %0d rows of %0d bytes, %0d nonzeros, tag %h", beats,
             rows, element_bytes, nnz, tag);
  end

  // Clear the bench state
  initial begin
    cycle          = 0;
    errors         = 0;
    unknown_cycles = 0;
    unmapped_beats = 0;
    ar_count       = 0;
    r_count        = 0;
    aw_count       = 0;
    w_count        = 0;
    b_count        = 0;
    record_bytes   = 0;
    running        = 1'b0;
    reset_unknown  = 1'b0;
    unknown_seen   = {CONTROL_COUNT{1'b0}};
    finished       = 1'b0;
    aw_head        = 0;
    aw_tail        = 0;
    w_beat         = 0;
    b_head         = 0;
    b_tail         = 0;
    for (port = 0; port < RD_PORTS; port = port + 1) begin
      rd_head[port] = 0;
      rd_tail[port] = 0;
      rd_beat[port] = 0;
    end
    for (index = 0; index < MAX_ROWS * 8; index = index + 1) y_written[index] = 1'b0;
    for (index = 0; index < RECORD_BYTES; index = index + 1) record_written[index] = 1'b0;
  end

  // Drive every input idle
  initial begin
    rst_n            = 1'b0;
    test_en          = 1'b0;
    qreq_n           = 1'b1;
    s_apb_psel       = 1'b0;
    s_apb_penable    = 1'b0;
    s_apb_pwrite     = 1'b0;
    s_apb_paddr      = {APB_ADDR_W{1'b0}};
    s_apb_pwdata     = {APB_DATA_W{1'b0}};
    s_apb_pstrb      = 4'h0;
    s_apb_pprot      = 3'b000;
    m_axi_rd_arready = {RD_PORTS{1'b0}};
    m_axi_rd_rvalid  = {RD_PORTS{1'b0}};
    m_axi_rd_rdata   = {RD_PORTS * DATA_W{1'b0}};
    m_axi_rd_rresp   = {RD_PORTS * 2{1'b0}};
    m_axi_rd_rlast   = {RD_PORTS{1'b0}};
    m_axi_rd_rid     = {RD_PORTS * ID_W{1'b0}};
    m_axi_wr_awready = 1'b0;
    m_axi_wr_wready  = 1'b0;
    m_axi_wr_bvalid  = 1'b0;
    m_axi_wr_bresp   = 2'b00;
    m_axi_wr_bid     = {ID_W{1'b0}};
  end

  // Stop a run that makes no progress
  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("gate-top: FAIL, watchdog at cycle %0d, %0d AR, %0d R, %0d AW, %0d W, %0d B", cycle,
               ar_count, r_count, aw_count, w_count, b_count);
      $finish;
    end
    if (running && cycle % REPORT_CYCLES == 0) begin
      $display("gate-top: cycle %0d, %0d AR, %0d R, %0d AW, %0d W, %0d B", cycle, ar_count,
               r_count, aw_count, w_count, b_count);
      $fflush;
    end
  end

  // Keep every control output known after reset
  always @(posedge clk) begin
    if (running && ^control_seen === 1'bx) begin
      report_unknown("during the job");
      unknown_cycles = unknown_cycles + 1;
    end
  end

  // Serve reads from the image after a fixed latency
  always @(posedge clk) begin
    if (rst_n) begin
      for (port = 0; port < RD_PORTS; port = port + 1) begin

        // Accept an address
        if (arvalid_seen[port] && m_axi_rd_arready[port]) begin
          burst_addr = araddr_seen[port*ADDR_W+:ADDR_W];
          if (arsize_seen[port*3+:3] !== AXI_SIZE_BEAT || arburst_seen[port*2+:2] !== AXI_BURST_INCR ||
              arid_seen[port*ID_W+:ID_W] !== {ID_W{1'b0}} || arlock_seen[port] !== 1'b0 ||
              arcache_seen[port*4+:4] !== AXI_CACHE_RESET || arprot_seen[port*3+:3] !== 3'b000 ||
              arqos_seen[port*4+:4] !== 4'h0 || arlen_seen[port*LEN_W+:LEN_W] > 7 ||
              burst_addr[4:0] !== 5'd0 || burst_addr[7:5] + arlen_seen[port*LEN_W+:LEN_W] > 7) begin
            $display("gate-top: error, read port %0d burst at %h, len %0d breaks the burst rules",
                     port, burst_addr, arlen_seen[port*LEN_W+:LEN_W]);
            note_error;
          end
          if (rd_tail[port] - rd_head[port] == QUEUE_DEPTH) begin
            $display("gate-top: error, read port %0d has more than %0d bursts in flight", port,
                     QUEUE_DEPTH);
            note_error;
          end
          if (verbose)
            $display(
                "gate-top: cycle %0d, read port %0d burst at %h, len %0d",
                cycle,
                port,
                burst_addr,
                arlen_seen[port*LEN_W+:LEN_W]
            );
          slot                = port * QUEUE_DEPTH + rd_tail[port] % QUEUE_DEPTH;
          rd_queue_addr[slot] = burst_addr;
          rd_queue_len[slot]  = arlen_seen[port*LEN_W+:LEN_W];
          rd_queue_due[slot]  = cycle + READ_LATENCY;
          rd_tail[port]       = rd_tail[port] + 1;
          ar_count            = ar_count + 1;
        end

        // Retire the beat on the bus
        if (m_axi_rd_rvalid[port] && rready_seen[port]) begin
          r_count = r_count + 1;
          if (m_axi_rd_rlast[port]) begin
            rd_head[port] = rd_head[port] + 1;
            rd_beat[port] = 0;
          end else begin
            rd_beat[port] = rd_beat[port] + 1;
          end
        end

        // Present the next beat once it is due
        slot = port * QUEUE_DEPTH + rd_head[port] % QUEUE_DEPTH;
        if (rd_head[port] != rd_tail[port] && cycle >= rd_queue_due[slot]) begin
          byte_addr = rd_queue_addr[slot] + BEAT_BYTES * rd_beat[port];
          if (!beat_mapped(byte_addr)) begin
            if (unmapped_beats == 0)
              $display(
                  "gate-top: note, cycle %0d, read port %0d beat at %h lies outside the image",
                  cycle,
                  port,
                  byte_addr
              );
            unmapped_beats = unmapped_beats + 1;
          end
          m_axi_rd_rvalid[port]               <= 1'b1;
          m_axi_rd_rdata[port*DATA_W+:DATA_W] <= memory_beat(byte_addr);
          m_axi_rd_rlast[port]                <= rd_beat[port] == rd_queue_len[slot];
        end else begin
          m_axi_rd_rvalid[port] <= 1'b0;
          m_axi_rd_rlast[port]  <= 1'b0;
        end
      end
      m_axi_rd_arready <= {RD_PORTS{1'b1}};
    end
  end

  // Store writes and answer each burst after a fixed latency
  always @(posedge clk) begin
    if (rst_n) begin

      // Accept an address
      if (awvalid_seen && m_axi_wr_awready) begin
        if (awsize_seen !== AXI_SIZE_BEAT || awburst_seen !== AXI_BURST_INCR || awid_seen !== {ID_W{1'b0}} ||
            awlock_seen !== 1'b0 || awcache_seen !== AXI_CACHE_RESET || awprot_seen !== 3'b000 ||
            awqos_seen !== 4'h0 || awlen_seen > 7 || awaddr_seen[4:0] !== 5'd0 || awaddr_seen[7:5] + awlen_seen > 7)
        begin
          $display("gate-top: error, write burst at %h, len %0d breaks the burst rules",
                   awaddr_seen, awlen_seen);
          note_error;
        end
        if (aw_tail - aw_head == QUEUE_DEPTH) begin
          $display("gate-top: error, more than %0d write bursts in flight", QUEUE_DEPTH);
          note_error;
        end
        if (verbose)
          $display(
              "gate-top: cycle %0d, write burst at %h, len %0d", cycle, awaddr_seen, awlen_seen
          );
        aw_queue_addr[aw_tail%QUEUE_DEPTH] = awaddr_seen;
        aw_queue_len[aw_tail%QUEUE_DEPTH]  = awlen_seen;
        aw_tail                            = aw_tail + 1;
        aw_count                           = aw_count + 1;
      end

      // Take a data beat of the oldest burst
      if (wvalid_seen && m_axi_wr_wready) begin
        w_count    = w_count + 1;
        slot       = aw_head % QUEUE_DEPTH;
        burst_addr = aw_queue_addr[slot] + BEAT_BYTES * w_beat;
        if (wlast_seen !== (w_beat == aw_queue_len[slot])) begin
          $display("gate-top: error, wlast %b on beat %0d of the burst at %h", wlast_seen, w_beat,
                   aw_queue_addr[slot]);
          note_error;
        end
        for (byte_index = 0; byte_index < STRB_W; byte_index = byte_index + 1) begin
          byte_addr = burst_addr + byte_index;
          if (wstrb_seen[byte_index] === 1'b1) begin
            if (byte_addr >= y_addr && byte_addr < y_addr + rows * element_bytes) begin
              index = byte_addr - y_addr;
              if (y_written[index]) begin
                $display("gate-top: error, y byte at %h written twice", byte_addr);
                note_error;
              end
              y_got[index]     = wdata_seen[8*byte_index+:8];
              y_written[index] = 1'b1;
            end else if (byte_addr >= cring_base && byte_addr < cring_base + RECORD_BYTES) begin
              index = byte_addr - cring_base;
              if (record_written[index]) begin
                $display("gate-top: error, record byte %0d written twice", index);
                note_error;
              end
              record_got[index]     = wdata_seen[8*byte_index+:8];
              record_written[index] = 1'b1;
              record_bytes          = record_bytes + 1;
            end else begin
              $display("gate-top: error, write to %h outside the y rows and the completion slot",
                       byte_addr);
              note_error;
            end
          end else if (wstrb_seen[byte_index] !== 1'b0) begin
            $display("gate-top: error, wstrb[%0d] is %b", byte_index, wstrb_seen[byte_index]);
            note_error;
          end
        end
        if (w_beat == aw_queue_len[slot]) begin
          w_beat                          = 0;
          aw_head                         = aw_head + 1;
          b_queue_due[b_tail%QUEUE_DEPTH] = cycle + WRITE_LATENCY;
          b_tail                          = b_tail + 1;
        end else begin
          w_beat = w_beat + 1;
        end
      end

      // Answer the oldest burst
      if (m_axi_wr_bvalid && bready_seen) begin
        b_head  = b_head + 1;
        b_count = b_count + 1;
      end
      m_axi_wr_bvalid  <= b_head != b_tail && cycle >= b_queue_due[b_head%QUEUE_DEPTH];
      m_axi_wr_awready <= 1'b1;

      // Take data only for an address already accepted
      m_axi_wr_wready  <= aw_head != aw_tail;
    end
  end

  // APB transfers
  task apb_access;
    input write;
    input [APB_ADDR_W-1:0] address;
    input [APB_DATA_W-1:0] data;
    begin
      @(posedge clk);
      s_apb_psel    <= 1'b1;
      s_apb_penable <= 1'b0;
      s_apb_pwrite  <= write;
      s_apb_paddr   <= address;
      s_apb_pwdata  <= write ? data : {APB_DATA_W{1'b0}};
      s_apb_pstrb   <= write ? 4'hF : 4'h0;
      @(posedge clk);
      s_apb_penable <= 1'b1;
      @(posedge clk);
      while (pready_seen !== 1'b1) @(posedge clk);
      read_value = prdata_seen;
      if (pslverr_seen !== 1'b0) begin
        $display("gate-top: error, pslverr %b on the access to %h", pslverr_seen, address);
        note_error;
      end
      s_apb_psel    <= 1'b0;
      s_apb_penable <= 1'b0;
      s_apb_pwrite  <= 1'b0;
    end
  endtask

  task apb_write;
    input [APB_ADDR_W-1:0] address;
    input [APB_DATA_W-1:0] data;
    begin
      apb_access(1'b1, address, data);
    end
  endtask

  task apb_expect;
    input [APB_ADDR_W-1:0] address;
    input [APB_DATA_W-1:0] mask;
    input [APB_DATA_W-1:0] value;
    input [8*16-1:0] name;
    begin
      apb_access(1'b0, address, {APB_DATA_W{1'b0}});
      if ((read_value & mask) !== value) begin
        $display("gate-top: error, %0s reads %h, expected %h under mask %h", name, read_value,
                 value, mask);
        note_error;
      end
    end
  endtask

  // Compare y and the record with the model
  task check_results;
    begin
      for (index = 0; index < rows && errors < ERROR_LIMIT; index = index + 1) begin
        got_word = 64'd0;
        missing  = 0;
        for (byte_index = element_bytes - 1; byte_index >= 0; byte_index = byte_index - 1) begin
          if (!y_written[index*element_bytes+byte_index]) missing = missing + 1;
          got_word = {got_word[55:0], y_got[index*element_bytes+byte_index]};
        end
        want_word = y_expect[index];
        if (missing != 0) begin
          $display("gate-top: error, %0d bytes of y row %0d never written", missing, index);
          note_error;
        end else if (got_word !== want_word) begin
          $display("gate-top: error, y row %0d is %h, the model gives %h", index, got_word,
                   want_word);
          note_error;
        end
      end
      if (record_bytes != RECORD_BYTES) begin
        $display("gate-top: error, %0d of the %0d record bytes written", record_bytes,
                 RECORD_BYTES);
        note_error;
      end
      for (slot = 0; slot < RECORD_BYTES / 8; slot = slot + 1) begin
        got_word = 64'd0;
        for (byte_index = 7; byte_index >= 0; byte_index = byte_index - 1)
        got_word = {got_word[55:0], record_got[slot*8+byte_index]};
        if (slot == 0 && got_word !== record_word0) begin
          $display("gate-top: error, record word 0 is %h, expected %h (tag, status OK, unit 0)",
                   got_word, record_word0);
          note_error;
        end
        if (slot == 1 && got_word !== 64'd0) begin
          $display("gate-top: error, record detail is %h, expected 0", got_word);
          note_error;
        end
        if (slot == 2) begin
          if (got_word === 64'd0 || ^got_word === 1'bx) begin
            $display("gate-top: error, record cycle count is %h", got_word);
            note_error;
          end else begin
            $display("gate-top: record gives %0d cycles in the datapath", got_word);
          end
        end
        if (slot == 3 && got_word !== nnz) begin
          $display("gate-top: error, record gives %h nonzeros, the model %h", got_word, nnz);
          note_error;
        end
      end
    end
  endtask

  // Reset, check the outputs, run one job
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    if (control_seen[CONTROL_COUNT-1] !== 1'b0 || arvalid_seen !== {RD_PORTS{1'b0}} ||
        rready_seen !== {RD_PORTS{1'b0}} || awvalid_seen !== 1'b0 || wvalid_seen !== 1'b0 ||
        bready_seen !== 1'b0) begin
      $display(
          "gate-top: error, a port accepts or offers a transfer in reset (pready %b arvalid %b rready %b",
          control_seen[CONTROL_COUNT-1], arvalid_seen, rready_seen);
      $display("gate-top:   awvalid %b wvalid %b bready %b)", awvalid_seen, wvalid_seen,
               bready_seen);
      note_error;
    end
    rst_n <= 1'b1;
    $display("gate-top: rst_n released after %0d cycles", RESET_CYCLES);
    $fflush;

    // Check the outputs in the first cycle after reset
    @(negedge clk);
    #(0.1);
    if (^control_seen === 1'bx) begin
      report_unknown("after reset");
      reset_unknown = 1'b1;
    end else begin
      $display("gate-top: all %0d control output bits known after reset (%b)", CONTROL_COUNT,
               control_seen);
    end
    $fflush;
    if (reset_only) begin
      if (reset_unknown) $display("gate-top: FAIL, control outputs unknown after reset");
      else $display("gate-top: PASS (reset check only)");
      $finish;
    end
    running = 1'b1;

    // Identify the build
    apb_expect(REG_ID, 32'hFFFFFFFF, ID_VALUE, "ID");
    apb_expect(REG_BUILD, 32'hFFFFFFFF, BUILD_VALUE, "BUILD");

    // Set up both rings and post the descriptor
    apb_write(REG_DRING_BASE_LO, dring_base[31:0]);
    apb_write(REG_DRING_BASE_HI, {16'd0, dring_base[47:32]});
    apb_write(REG_DRING_SIZE, {16'd0, dring_size});
    apb_write(REG_CRING_BASE_LO, cring_base[31:0]);
    apb_write(REG_CRING_BASE_HI, {16'd0, cring_base[47:32]});
    apb_write(REG_CRING_SIZE, {16'd0, cring_size});
    apb_write(REG_IRQ_ENABLE, IRQ_ALL);
    apb_write(REG_CTRL, CTRL_ENABLE);
    apb_write(REG_DRING_PROD, 32'd1);
    $display("gate-top: doorbell at cycle %0d", cycle);
    $fflush;

    // Wait for the interrupt
    @(posedge clk);
    while (irq_seen !== 1'b1) @(posedge clk);
    $display("gate-top: irq at cycle %0d", cycle);
    $fflush;

    // Read back the ring state and the counters
    apb_expect(REG_IRQ_STATUS, 32'hFFFFFFFF, IRQ_DONE, "IRQ_STATUS");
    apb_expect(REG_STATUS, 32'h0000FF07, 32'h0, "STATUS");
    apb_expect(REG_DRING_CONS, 32'h0000FFFF, 32'd1, "DRING_CONS");
    apb_expect(REG_CRING_WR, 32'h0000FFFF, 32'd1, "CRING_WR");
    apb_expect(REG_CNT_JOBS, 32'hFFFFFFFF, 32'd1, "CNT_JOBS");
    apb_expect(REG_CNT_NNZ_LO, 32'hFFFFFFFF, nnz[31:0], "CNT_NNZ_LO");
    check_results;
    finished = 1'b1;

    if (unmapped_beats != 0)
      $display("gate-top: note, %0d read beats outside the image returned zero", unmapped_beats);
    if (unknown_cycles != 0) begin
      $display("gate-top: error, control outputs unknown in %0d cycles of the job", unknown_cycles);
      errors = errors + 1;
    end
    if (reset_unknown) begin
      $display("gate-top: error, control outputs were unknown after reset");
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("gate-top: %0d rows and the record match the model at cycle %0d", rows, cycle);
      $display("gate-top: PASS");
    end else begin
      $display("gate-top: FAIL, %0d errors", errors);
    end
    $finish;
  end

  // Dump the levels and scopes of MW_GATE_DUMP between two cycles
  // (-DMW_GATE_DUMP=0,u_dut.u_seq takes every level of u_seq)
`ifdef MW_GATE_DUMP
  reg     [1023:0] dump_path;
  integer          dump_from;
  integer          dump_to;

  initial begin
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "tb_gate_top.vcd";
    if (!$value$plusargs("dump_from=%d", dump_from)) dump_from = 0;
    if (!$value$plusargs("dump_to=%d", dump_to)) dump_to = WATCHDOG_CYCLES;
    $dumpfile(dump_path);
    $dumpvars(1, tb_gate_top);
    $dumpvars(`MW_GATE_DUMP);
    $dumpoff;
    wait (cycle >= dump_from);
    $display("gate-top: dumping %0s from cycle %0d", dump_path, cycle);
    $dumpon;
    wait (cycle >= dump_to);
    $dumpoff;
    $display("gate-top: dump ends at cycle %0d", cycle);
  end
`endif

endmodule
