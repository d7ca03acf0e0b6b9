// Power manager Q-channel checker

module mw_pwr_q_chk (
    input logic clk,
    input logic rst_n,
    input logic qreq_n,
    input logic qaccept_n,
    input logic qdeny,
    input logic qactive,
    input logic s_apb_psel,
    input logic s_apb_pwrite,
    input logic quiet,
    input logic work_pending,
    input logic run_allowed,
    input logic accepted
);

  default clocking cb @(posedge clk);
  endclocking

  // Check the controller side, which the testbench drives
  // The channel outputs are registered, so the controller may answer them in
  // the cycle they change, and the unit's outputs follow the request of the
  // cycle before.
  a_request_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> qreq_n)
  else $error("mw_pwr_q_chk %m: qreq_n low in reset");
  a_request_from_run :
  assert property (disable iff (!rst_n) $fell(qreq_n) |-> qaccept_n && !qdeny)
  else $error("mw_pwr_q_chk %m: request outside the run state");
  a_release_after_answer :
  assert property (disable iff (!rst_n) $rose(qreq_n) |-> qaccept_n == qdeny)
  else $error("mw_pwr_q_chk %m: request withdrawn before an answer");

  // Check the channel after reset
  a_reset_run :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> qaccept_n && !qdeny)
  else $error("mw_pwr_q_chk %m: channel not in the run state after reset");

  // Check entry to and exit from the stopped and denied states
  a_accept_entry :
  assert property (disable iff (!rst_n) $fell(qaccept_n) |-> $past(!qreq_n && !qdeny))
  else $error("mw_pwr_q_chk %m: accept without a request");
  a_accept_quiet :
  assert property (disable iff (!rst_n) $fell(
      qaccept_n
  ) |-> $past(
      quiet && !(s_apb_psel && s_apb_pwrite)
  ))
  else $error("mw_pwr_q_chk %m: accept decided while busy or on a register write");
  a_accept_exit :
  assert property (disable iff (!rst_n) $rose(qaccept_n) |-> $past(qreq_n))
  else $error("mw_pwr_q_chk %m: accept dropped while the request is held");
  a_deny_entry :
  assert property (disable iff (!rst_n) $rose(qdeny) |-> $past(!qreq_n && qaccept_n))
  else $error("mw_pwr_q_chk %m: deny without a request");
  a_deny_exit :
  assert property (disable iff (!rst_n) $fell(qdeny) |-> $past(qreq_n))
  else $error("mw_pwr_q_chk %m: deny dropped while the request is held");

  // Check the answer and the exit within the synchronizer delay
  a_answer :
  assert property (disable iff (!rst_n) $past(
      !qreq_n, 1
  ) && $past(
      !qreq_n, 2
  ) && $past(
      !qreq_n, 3
  ) |-> !qaccept_n || qdeny)
  else $error("mw_pwr_q_chk %m: no answer three cycles into a request");
  a_release :
  assert property (disable iff (!rst_n) $past(
      qreq_n, 1
  ) && $past(
      qreq_n, 2
  ) && $past(
      qreq_n, 3
  ) |-> qaccept_n && !qdeny)
  else $error("mw_pwr_q_chk %m: not back in the run state three cycles after the release");

  // Check that no work starts around a request
  // The synchronized request is the port two cycles back, or high in reset.
  a_no_start :
  assert property (disable iff (!rst_n) run_allowed |-> qaccept_n && !qdeny && !accepted && ($past(
      qreq_n, 2
  ) || !$past(
      rst_n, 1
  ) || !$past(
      rst_n, 2
  )))
  else $error("mw_pwr_q_chk %m: start allowed around a request");
  a_accepted :
  assert property (disable iff (!rst_n) accepted == !qaccept_n)
  else $error("mw_pwr_q_chk %m: accepted differs from the channel");
  a_active :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) |-> qactive == ($past(
      work_pending
  ) || s_apb_psel))
  else $error("mw_pwr_q_chk %m: qactive does not follow the pending work and psel");

  c_accept_exit :
  cover property (disable iff (!rst_n) $rose(qaccept_n));
  c_deny_exit :
  cover property (disable iff (!rst_n) $fell(qdeny));

endmodule

bind mw_pwr mw_pwr_q_chk u_mw_pwr_q_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .qreq_n      (qreq_n),
    .qaccept_n   (qaccept_n),
    .qdeny       (qdeny),
    .qactive     (qactive),
    .s_apb_psel  (s_apb_psel),
    .s_apb_pwrite(s_apb_pwrite),
    .quiet       (quiet),
    .work_pending(work_pending),
    .run_allowed (run_allowed),
    .accepted    (accepted)
);
