// Mweru-SpMV Q-channel checker

module mw_pwr_chk (
    input logic clk,
    input logic rst_n,
    input logic qreq_sync_n,
    input logic qaccept_n,
    input logic qdeny,
    input logic quiet,
    input logic run_allowed,
    input logic accepted
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check channel encoding
  a_accept_deny_exclusive :
  assert property (!(!qaccept_n && qdeny))
  else $error("mw_pwr_chk %m: accept and deny together");

  // Check accept entry and exit
  a_accept_needs_request :
  assert property ($fell(qaccept_n) |-> $past(!qreq_sync_n && quiet))
  else $error("mw_pwr_chk %m: accept without a request or while busy");
  a_accept_held :
  assert property (!qaccept_n && !qreq_sync_n |=> !qaccept_n)
  else $error("mw_pwr_chk %m: accept dropped while the request is held");
  a_deny_held :
  assert property (qdeny && !qreq_sync_n |=> qdeny)
  else $error("mw_pwr_chk %m: deny dropped while the request is held");
  a_deny_needs_request :
  assert property ($rose(qdeny) |-> $past(!qreq_sync_n))
  else $error("mw_pwr_chk %m: deny without a request");

  // Check that no work starts around a request
  a_no_start_when_requested :
  assert property (!qreq_sync_n || accepted |-> !run_allowed)
  else $error("mw_pwr_chk %m: start allowed while a request is pending");

  c_accept :
  cover property ($fell(qaccept_n));
  c_deny :
  cover property ($rose(qdeny));

endmodule

bind mw_pwr mw_pwr_chk u_mw_pwr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .qreq_sync_n(qreq_sync_n),
    .qaccept_n  (qaccept_n),
    .qdeny      (qdeny),
    .quiet      (quiet),
    .run_allowed(run_allowed),
    .accepted   (accepted)
);
