// Floating-point unit gate-level bench

`timescale 1ns / 1ps

module tb_fp_gate;

  parameter LATENCY = 6;
  parameter RESET_CYCLES = 4;
  parameter MAX_VECTORS = 4096;
  parameter FP_W = 64;
  parameter HALF_W = 32;
  parameter WATCHDOG_SLACK = 100;

  reg             clk;
  reg             rst_n;
  reg             in_valid;
  reg             prec;
  reg  [FP_W-1:0] a;
  reg  [FP_W-1:0] b;
  wire            out_valid;
  wire [FP_W-1:0] out_data;

  `MW_GATE_UNIT u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .prec     (prec),
      .a        (a),
      .b        (b),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  reg     [     0:0] vec_prec  [0:MAX_VECTORS-1];
  reg     [FP_W-1:0] vec_a     [0:MAX_VECTORS-1];
  reg     [FP_W-1:0] vec_b     [0:MAX_VECTORS-1];
  reg     [FP_W-1:0] vec_expect[0:MAX_VECTORS-1];
  integer            vec_issue [0:MAX_VECTORS-1];

  integer            count;
  integer            issued;
  integer            checked;
  integer            errors;
  integer            cycle;
  integer            watchdog;
  integer            seed;
  integer            report_step;
  integer            file;
  integer            fields;
  integer            prec_field;
  reg     [    1023:0] vector_path;
  reg     [FP_W-1:0] field_a;
  reg     [FP_W-1:0] field_b;
  reg     [FP_W-1:0] field_expect;
  reg                drive;
  reg                stop;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Read the vectors of the unit test's generator
  initial begin
    if (!$value$plusargs("vectors=%s", vector_path)) begin
      $display("gate: FAIL, no +vectors file given");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    file = $fopen(vector_path, "r");
    if (file == 0) begin
      $display("gate: FAIL, cannot open %0s", vector_path);
      $finish;
    end
    count  = 0;
    fields = 4;
    while (fields == 4 && count < MAX_VECTORS) begin
      fields = $fscanf(file, "%d %h %h %h\n", prec_field, field_a, field_b, field_expect);
      if (fields == 4) begin
        vec_prec[count]   = prec_field;
        vec_a[count]      = field_a;
        vec_b[count]      = field_b;
        vec_expect[count] = field_expect;
        count             = count + 1;
      end
    end
    $fclose(file);
    if (count == 0) begin
      $display("gate: FAIL, no vectors in %0s", vector_path);
      $finish;
    end
    $display("gate: %0d vectors read", count);

    // Hold reset with every input unknown, from a netlist of unknown flops
    cycle    = 0;
    rst_n    = 1'b0;
    in_valid = 1'bx;
    prec     = 1'bx;
    a        = {FP_W{1'bx}};
    b        = {FP_W{1'bx}};
    repeat (RESET_CYCLES) @(negedge clk);
    if (out_valid !== 1'b0) begin
      $display("gate: FAIL, out_valid is %b at the end of reset", out_valid);
      $finish;
    end
    $display("gate: out_valid known and low after %0d reset cycles", RESET_CYCLES);

    // Issue every vector, with idle cycles of random data between bursts
    rst_n       = 1'b1;
    issued      = 0;
    checked     = 0;
    errors      = 0;
    stop        = 1'b0;
    watchdog    = count * (LATENCY + 2) + WATCHDOG_SLACK;
    report_step = (count + 3) / 4;
    while (checked < count && cycle < watchdog && !stop) begin
      if (out_valid !== 1'b0 && out_valid !== 1'b1) begin
        $display("gate: out_valid is %b at cycle %0d", out_valid, cycle);
        errors = errors + 1;
      end else if (out_valid) begin
        if (checked >= issued) begin
          $display("gate: unexpected out_valid at cycle %0d", cycle);
          errors = errors + 1;
        end else begin
          if (cycle - vec_issue[checked] != LATENCY) begin
            $display("gate: latency %0d for vector %0d", cycle - vec_issue[checked], checked);
            errors = errors + 1;
          end
          if (out_data !== vec_expect[checked]) begin
            if (errors < 20) begin
              $display("gate: mismatch prec %0d a %h b %h got %h want %h", vec_prec[checked],
                       vec_a[checked], vec_b[checked], out_data, vec_expect[checked]);
            end
            errors = errors + 1;
          end
          checked = checked + 1;
          if (checked % report_step == 0) $display("gate: %0d of %0d checked", checked, count);
        end
      end else if (checked < issued && cycle - vec_issue[checked] > LATENCY) begin
        $display("gate: missing result for vector %0d", checked);
        errors = errors + 1;
        stop   = 1'b1;
      end

      // A binary32 operation carries junk in the upper half of its operands
      drive = issued < count && ($unsigned($random(seed)) % 8) != 0;
      if (drive) begin
        in_valid          = 1'b1;
        prec              = vec_prec[issued];
        a                 = vec_a[issued];
        b                 = vec_b[issued];
        if (prec) begin
          a[FP_W-1:HALF_W] = $random(seed);
          b[FP_W-1:HALF_W] = $random(seed);
        end
        vec_issue[issued] = cycle;
        issued            = issued + 1;
      end else begin
        in_valid = 1'b0;
        prec     = $random(seed);
        a        = {$random(seed), $random(seed)};
        b        = {$random(seed), $random(seed)};
      end
      @(negedge clk);
    end

    if (checked < count && !stop) begin
      $display("gate: cycle watchdog at cycle %0d, %0d of %0d checked", cycle, checked, count);
      errors = errors + 1;
    end
    $display("gate: %0d vectors, %0d errors", checked, errors);
    if (errors == 0) $display("gate: PASS");
    else $display("gate: FAIL");
    $finish;
  end

endmodule
