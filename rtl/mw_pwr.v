// Mweru-SpMV Q-channel power manager

module mw_pwr (
    input  wire clk,
    input  wire rst_n,
    input  wire qreq_n,
    output wire qaccept_n,
    output wire qdeny,
    output wire qactive,
    input  wire s_apb_psel,
    input  wire s_apb_pwrite,
    input  wire quiet,
    input  wire work_pending,
    output wire run_allowed,
    output wire accepted
);

  localparam [1:0] Q_RUN = 2'd0;
  localparam [1:0] Q_ACCEPTED = 2'd1;
  localparam [1:0] Q_DENIED = 2'd2;

  wire       qreq_sync_n;
  reg  [1:0] q_state_reg;
  reg  [1:0] q_state_next;
  reg        pending_reg;

  // Synchronize request
  mw_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreq_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (qreq_n),
      .q    (qreq_sync_n)
  );

  // Decide on a request
  // A register write in the deciding cycle may be a doorbell or a resume that
  // the registered state does not show yet, so it is denied.
  always @(*) begin
    q_state_next = q_state_reg;
    case (q_state_reg)
      Q_RUN: begin
        if (!qreq_sync_n) begin
          if (quiet && !(s_apb_psel && s_apb_pwrite)) q_state_next = Q_ACCEPTED;
          else q_state_next = Q_DENIED;
        end
      end
      Q_ACCEPTED: begin
        if (qreq_sync_n) q_state_next = Q_RUN;
      end
      Q_DENIED: begin
        if (qreq_sync_n) q_state_next = Q_RUN;
      end
      default: q_state_next = Q_RUN;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      q_state_reg <= Q_RUN;
      pending_reg <= 1'b0;
    end else begin
      q_state_reg <= q_state_next;
      pending_reg <= work_pending;
    end
  end

  // Drive channel outputs
  assign qaccept_n   = (q_state_reg != Q_ACCEPTED);
  assign qdeny       = (q_state_reg == Q_DENIED);
  assign qactive     = pending_reg || s_apb_psel;
  assign accepted    = (q_state_reg == Q_ACCEPTED);
  assign run_allowed = (q_state_reg == Q_RUN) && qreq_sync_n;

endmodule
