// Q-channel proof of the power manager

`include "mw_defs.vh"

module mw_pwr_formal #(
    parameter int LANES = 4,
    parameter int UNITS = LANES + 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     qreq_n,
    input logic                     s_apb_psel,
    input logic                     s_apb_pwrite,
    input logic                     quiet,
    input logic                     work_pending,
    input logic                     datapath_idle,
    input logic [        UNITS-1:0] unit_idle,
    input logic [        UNITS-1:0] unit_wake,
    input logic                     lanes_idle,
    input logic [              3:0] ecc_inject,
    input logic [`MW_ECC_BIT_W-1:0] ecc_inject_bit0,
    input logic [`MW_ECC_BIT_W-1:0] ecc_inject_bit1,
    input logic [    `MW_ROW_W-1:0] ecc_inject_entry
);

  logic             qaccept_n;
  logic             qdeny;
  logic             qactive;
  logic             run_allowed;
  logic             accepted;
  logic [UNITS-1:0] unit_en;

  mw_pwr #(
      .LANES(LANES),
      .UNITS(UNITS)
  ) u_pwr (
      .clk             (clk),
      .rst_n           (rst_n),
      .qreq_n          (qreq_n),
      .qaccept_n       (qaccept_n),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .s_apb_psel      (s_apb_psel),
      .s_apb_pwrite    (s_apb_pwrite),
      .quiet           (quiet),
      .work_pending    (work_pending),
      .run_allowed     (run_allowed),
      .accepted        (accepted),
      .datapath_idle   (datapath_idle),
      .unit_idle       (unit_idle),
      .unit_wake       (unit_wake),
      .lanes_idle      (lanes_idle),
      .ecc_inject      (ecc_inject),
      .ecc_inject_bit0 (ecc_inject_bit0),
      .ecc_inject_bit1 (ecc_inject_bit1),
      .ecc_inject_entry(ecc_inject_entry),
      .unit_en         (unit_en)
  );

  // Keep the last cycle's channel and inputs
  logic initial_cycle = 1'b1;
  logic past_rst_n;
  logic past_qreq_n;
  logic past_qaccept_n;
  logic past_qdeny;
  logic past_decide_ok;
  logic past_pending;
  logic seen_qreq_n;
  logic [1:0] request_age;
  logic [1:0] release_age;

  always_ff @(posedge clk) begin
    initial_cycle  <= 1'b0;
    past_rst_n     <= rst_n;
    past_qreq_n    <= qreq_n;
    past_qaccept_n <= qaccept_n;
    past_qdeny     <= qdeny;
    past_decide_ok <= quiet && !(s_apb_psel && s_apb_pwrite);
    past_pending   <= rst_n && work_pending;
    seen_qreq_n    <= !rst_n || past_qreq_n;
  end

  // Count the cycles the request has been low, and high, up to three
  // The request is high in reset, so reset cycles count as released.
  always_ff @(posedge clk) begin
    if (!rst_n || qreq_n) request_age <= '0;
    else if (request_age != 2'd3) request_age <= request_age + 1'b1;
    if (!qreq_n) release_age <= '0;
    else if (release_age != 2'd3) release_age <= release_age + 1'b1;
  end

  // Follow the controller rules of the Q-channel
  // The request is high in reset, falls only from the run state and
  // rises only once it has been accepted or denied. The channel outputs are
  // registered, so the controller may answer them in the cycle they change.
  always_comb begin
    if (initial_cycle) assume (!rst_n);
    if (!rst_n) assume (qreq_n);
    if (!initial_cycle && past_qreq_n && !qreq_n) assume (qaccept_n && !qdeny);
    if (!initial_cycle && !past_qreq_n && qreq_n) assume (qaccept_n == qdeny);
  end

  logic accept_fell;
  logic accept_rose;
  logic deny_rose;
  logic deny_fell;

  assign accept_fell = past_qaccept_n && !qaccept_n;
  assign accept_rose = !past_qaccept_n && qaccept_n;
  assign deny_rose   = !past_qdeny && qdeny;
  assign deny_fell   = past_qdeny && !qdeny;

  // Check the device side of the handshake
  always_comb begin
    if (!initial_cycle && !past_rst_n) begin
      a_reset_run : assert (qaccept_n && !qdeny);
    end
    if (!initial_cycle && past_rst_n && rst_n) begin
      a_accept_deny : assert (qaccept_n || !qdeny);
      a_accept_entry : assert (!accept_fell || (!past_qreq_n && !past_qdeny));
      a_accept_quiet : assert (!accept_fell || past_decide_ok);
      a_accept_exit : assert (!accept_rose || past_qreq_n);
      a_deny_entry : assert (!deny_rose || (!past_qreq_n && past_qaccept_n));
      a_deny_exit : assert (!deny_fell || past_qreq_n);
      a_answer : assert (request_age != 2'd3 || !qaccept_n || qdeny);
      a_release : assert (release_age != 2'd3 || (qaccept_n && !qdeny));
      a_no_start : assert (!run_allowed || (qaccept_n && !qdeny && !accepted && seen_qreq_n));
      a_accepted : assert (accepted == !qaccept_n);
      a_active : assert (qactive == (past_pending || s_apb_psel));
    end
  end

endmodule
