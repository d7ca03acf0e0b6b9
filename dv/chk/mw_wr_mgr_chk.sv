// Bound checker of mw_wr_mgr: AXI4 write handshake rules (valid held and
// payload stable until ready), fixed AW fields, WLAST on the right beat, the
// outstanding limit, B only for a write whose AW and last W have both been
// accepted, the reset values, and the input side (bursts, beats, records).

// The checker takes every port of mw_wr_mgr; some bits are not checked.
/* verilator lint_off UNUSEDSIGNAL */
module mw_wr_mgr_chk #(
    parameter int MAX_OUT = 32
) (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axi_wr_awvalid,
    input logic         m_axi_wr_awready,
    input logic [ 47:0] m_axi_wr_awaddr,
    input logic [  7:0] m_axi_wr_awlen,
    input logic [  2:0] m_axi_wr_awsize,
    input logic [  1:0] m_axi_wr_awburst,
    input logic [  3:0] m_axi_wr_awid,
    input logic [  3:0] m_axi_wr_awcache,
    input logic [  2:0] m_axi_wr_awprot,
    input logic         m_axi_wr_awlock,
    input logic [  3:0] m_axi_wr_awqos,
    input logic         m_axi_wr_wvalid,
    input logic         m_axi_wr_wready,
    input logic [255:0] m_axi_wr_wdata,
    input logic [ 31:0] m_axi_wr_wstrb,
    input logic         m_axi_wr_wlast,
    input logic         m_axi_wr_bvalid,
    input logic         m_axi_wr_bready,
    input logic [  1:0] m_axi_wr_bresp,
    input logic [  3:0] m_axi_wr_bid,
    input logic         s_wb_valid,
    input logic         s_wb_ready,
    input logic [ 47:0] s_wb_addr,
    input logic [  2:0] s_wb_len,
    input logic         s_wb_last_of_job,
    input logic         s_wbd_valid,
    input logic         s_wbd_ready,
    input logic [255:0] s_wbd_data,
    input logic [ 31:0] s_wbd_strb,
    input logic         s_wbd_last,
    input logic         s_rec_valid,
    input logic         s_rec_ready,
    input logic [ 47:0] s_rec_addr,
    input logic [255:0] s_rec_data,
    input logic         m_rec_bvalid,
    input logic         m_rec_berr,
    input logic [  1:0] wr_busy,
    input logic [  1:0] wr_error,
    input logic [ 95:0] wr_err_addr,
    input logic [  1:0] wr_clear,
    input logic [  1:0] job_id,
    input logic [ 31:0] axi_attr,
    input logic         idle,
    input logic         abort
);

  wire aw_fire = m_axi_wr_awvalid && m_axi_wr_awready;
  wire w_fire = m_axi_wr_wvalid && m_axi_wr_wready;
  wire b_fire = m_axi_wr_bvalid && m_axi_wr_bready;

  // Reset values, and BREADY high outside reset.
  a_reset_low :
  assert property (@(posedge clk) $past(
      !rst_n
  ) |-> !m_axi_wr_awvalid && !m_axi_wr_wvalid && !m_axi_wr_bready)
  else $error("mw_wr_mgr_chk %m: AXI valid or BREADY high after a reset cycle");
  a_bready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> m_axi_wr_bready)
  else $error("mw_wr_mgr_chk %m: BREADY low outside reset");

  // Valid held and payload stable until ready.
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_awvalid && !m_axi_wr_awready |=> m_axi_wr_awvalid &&
      $stable(
      {m_axi_wr_awaddr, m_axi_wr_awlen, m_axi_wr_awsize, m_axi_wr_awburst,
               m_axi_wr_awid, m_axi_wr_awcache, m_axi_wr_awprot, m_axi_wr_awlock,
               m_axi_wr_awqos}
  ))
  else $error("mw_wr_mgr_chk %m: AW dropped or changed before AWREADY");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wr_wvalid && !m_axi_wr_wready |=> m_axi_wr_wvalid &&
      $stable(
      {m_axi_wr_wdata, m_axi_wr_wstrb, m_axi_wr_wlast}
  ))
  else $error("mw_wr_mgr_chk %m: W dropped or changed before WREADY");

  // Fixed AW fields, no 4 KB crossing, beat-aligned addresses.
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wr_awvalid |->
      m_axi_wr_awsize == 3'd5 && m_axi_wr_awburst == 2'b01 && m_axi_wr_awid == 4'd0 &&
      !m_axi_wr_awlock && m_axi_wr_awlen <= 8'd7 && m_axi_wr_awaddr[4:0] == 5'd0 &&
      {1'b0, m_axi_wr_awaddr[11:5]} + {1'b0, m_axi_wr_awlen[6:0]} <= 8'd127)
  else
    $error(
        "mw_wr_mgr_chk %m: bad AW fields, address %h length %0d", m_axi_wr_awaddr, m_axi_wr_awlen
    );

  // Input side: bursts carry whole beats and the last mark on the last one;
  // valid held and payload stable until ready (mw_ybuf and mw_cmd rules).
  // An abort lets the y buffer drop a burst that was not taken, because it issues no new request.
  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_wb_valid && !s_wb_ready |=> s_wb_valid &&
      $stable(
      {s_wb_addr, s_wb_len, s_wb_last_of_job}
  ))
  else $error("mw_wr_mgr_chk %m: burst dropped or changed before ready");
  a_wbd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
      s_wbd_valid && !s_wbd_ready |=> s_wbd_valid &&
      $stable(
      {s_wbd_data, s_wbd_strb, s_wbd_last}
  ))
  else $error("mw_wr_mgr_chk %m: beat dropped or changed before ready");
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rec_valid && !s_rec_ready |=> s_rec_valid && $stable(
      {s_rec_addr, s_rec_data}
  ))
  else $error("mw_wr_mgr_chk %m: record dropped or changed before ready");

  // Bookkeeping for WLAST, the outstanding limit and B.
  int unsigned n_aw_new, n_aw, n_wlast, n_b;
  logic [7:0] aw_lens[$];  // per AW presented, in order
  int unsigned w_beat;
  logic [2:0] wb_lens[$];  // per burst taken from mw_ybuf
  int unsigned wbd_beat;
  logic aw_new;
  logic aw_pend_q;  // AW presented and not yet accepted
  logic [1:0] kinds[$];  // {record, slot} per AW presented, for B
  logic wb_take_q;  // a burst was taken last cycle (its AW loads)
  logic wb_slot_q;
  int unsigned busy_n[2];  // model: bursts taken and not answered
  logic [1:0] err_m;  // model of wr_error
  logic [47:0] addrs[$];  // address per AW presented, for B
  logic [47:0] err_addr_m[2];  // model of the first failed burst address
  logic rec_b_exp_q;  // model: record response pulse expected
  logic rec_berr_exp_q;
  int unsigned rec_b_q;
  logic [31:0] attr_q;  // axi_attr of the cycle before

  assign aw_new = m_axi_wr_awvalid && !aw_pend_q;

  always @(posedge clk) begin
    attr_q <= axi_attr;
    if (!rst_n) begin
      n_aw_new  <= 0;
      n_aw      <= 0;
      n_wlast   <= 0;
      n_b       <= 0;
      w_beat    <= 0;
      wbd_beat  <= 0;
      aw_pend_q <= 1'b0;
      rec_b_q   <= 0;
      aw_lens.delete();
      wb_lens.delete();
      kinds.delete();
      addrs.delete();
      wb_take_q <= 1'b0;
      busy_n[0] <= 0;
      busy_n[1] <= 0;
      err_m <= 2'b00;
      rec_b_exp_q <= 1'b0;
      rec_berr_exp_q <= 1'b0;
    end else begin
      aw_pend_q <= m_axi_wr_awvalid && !m_axi_wr_awready;
      // Kind of each AW: a burst's AW is presented the cycle after it is
      // taken from mw_ybuf; any other AW is a record.
      wb_take_q <= s_wb_valid && s_wb_ready;
      wb_slot_q <= job_id[0];
      if (aw_new) begin
        kinds.push_back({!wb_take_q, wb_slot_q});
        addrs.push_back(m_axi_wr_awaddr);
        // Compare with axi_attr of the cycle before the AW appears, because the burst copies it in the
        // cycle it is loaded, and an AXI_ATTR write in that cycle lands one edge later.
        if (wb_take_q) begin
          a_attr :
          assert (m_axi_wr_awcache == attr_q[7:4] && m_axi_wr_awprot == attr_q[14:12] &&
                  m_axi_wr_awqos == attr_q[23:20])
          else
            $error(
                "mw_wr_mgr_chk %m: AW attributes %h %h %h differ from axi_attr %h of the cycle before",
                m_axi_wr_awcache,
                m_axi_wr_awprot,
                m_axi_wr_awqos,
                attr_q
            );
        end
      end
      rec_b_exp_q    <= 1'b0;
      rec_berr_exp_q <= 1'b0;
      for (int s = 0; s < 2; s++) begin
        if (wr_clear[s]) err_m[s] <= 1'b0;
      end
      if (s_wb_valid && s_wb_ready) busy_n[job_id[0]] <= busy_n[job_id[0]] + 1;
      if (b_fire && kinds.size() != 0) begin
        a_bid :
        assert (m_axi_wr_bid == 4'd0)
        else $error("mw_wr_mgr_chk %m: BID %0d", m_axi_wr_bid);
        if (kinds[0][1]) begin
          rec_b_exp_q    <= 1'b1;
          rec_berr_exp_q <= m_axi_wr_bresp[1];
        end else begin
          if (m_axi_wr_bresp[1]) err_m[kinds[0][0]] <= 1'b1;
          if (m_axi_wr_bresp[1] && (!err_m[kinds[0][0]] || wr_clear[kinds[0][0]]))
            err_addr_m[kinds[0][0]] <= addrs[0];
          if (s_wb_valid && s_wb_ready && job_id[0] == kinds[0][0])
            busy_n[kinds[0][0]] <= busy_n[kinds[0][0]];
          else busy_n[kinds[0][0]] <= busy_n[kinds[0][0]] - 1;
        end
        void'(kinds.pop_front());
        void'(addrs.pop_front());
      end
      a_busy :
      assert (wr_busy == {busy_n[1] != 0, busy_n[0] != 0})
      else $error("mw_wr_mgr_chk %m: wr_busy %b, model %0d %0d", wr_busy, busy_n[1], busy_n[0]);
      a_error :
      assert (wr_error == err_m)
      else $error("mw_wr_mgr_chk %m: wr_error %b, model %b", wr_error, err_m);
      for (int s = 0; s < 2; s++) begin
        a_error_addr :
        assert (!wr_error[s] || wr_err_addr[s*48+:48] == err_addr_m[s])
        else
          $error(
              "mw_wr_mgr_chk %m: slot %0d error address %h, model %h",
              s,
              wr_err_addr[s*48+:48],
              err_addr_m[s]
          );
      end
      a_rec_resp :
      assert (m_rec_bvalid == rec_b_exp_q && (!m_rec_bvalid || m_rec_berr == rec_berr_exp_q))
      else
        $error(
            "mw_wr_mgr_chk %m: record response %b %b, expected %b %b",
            m_rec_bvalid,
            m_rec_berr,
            rec_b_exp_q,
            rec_berr_exp_q
        );
      if (aw_new) begin
        aw_lens.push_back(m_axi_wr_awlen);
        n_aw_new <= n_aw_new + 1;
      end
      if (aw_fire) n_aw <= n_aw + 1;
      if (s_rec_valid && s_rec_ready) rec_b_q <= rec_b_q + 1;

      // Outstanding: AW presented and not yet answered.
      a_outstanding :
      assert (n_aw_new - n_b <= MAX_OUT)
      else $error("mw_wr_mgr_chk %m: %0d writes outstanding", n_aw_new - n_b);

      if (w_fire) begin
        if (aw_lens.size() == 0) $error("mw_wr_mgr_chk %m: W beat with no AW presented");
        else begin
          a_wlast :
          assert (m_axi_wr_wlast == (w_beat == int'(aw_lens[0])))
          else
            $error(
                "mw_wr_mgr_chk %m: WLAST %b on beat %0d of length %0d",
                m_axi_wr_wlast,
                w_beat,
                aw_lens[0]
            );
          if (w_beat == int'(aw_lens[0])) begin
            void'(aw_lens.pop_front());
            w_beat <= 0;
          end else w_beat <= w_beat + 1;
        end
        if (m_axi_wr_wlast) n_wlast <= n_wlast + 1;
      end

      if (b_fire) begin
        a_b_outstanding :
        assert (n_b < n_aw && n_b < n_wlast)
        else $error("mw_wr_mgr_chk %m: B with no write outstanding");
        n_b <= n_b + 1;
      end

      if (s_wb_valid && s_wb_ready) wb_lens.push_back(s_wb_len);
      if (s_wbd_valid && s_wbd_ready) begin
        if (wb_lens.size() == 0) $error("mw_wr_mgr_chk %m: beat taken before its burst");
        else begin
          a_wbd_last :
          assert (s_wbd_last == (wbd_beat == int'(wb_lens[0])))
          else
            $error(
                "mw_wr_mgr_chk %m: s_wbd_last %b on beat %0d of length %0d",
                s_wbd_last,
                wbd_beat,
                wb_lens[0]
            );
          if (wbd_beat == int'(wb_lens[0])) begin
            void'(wb_lens.pop_front());
            wbd_beat <= 0;
          end else wbd_beat <= wbd_beat + 1;
        end
      end
    end
  end

  // The idle output is never high with a write outstanding.
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> n_aw_new == n_b)
  else $error("mw_wr_mgr_chk %m: idle with writes outstanding");

  // A record response pulse only after a record's beat went out.
  a_rec_b :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_bvalid |-> rec_b_q != 0)
  else $error("mw_wr_mgr_chk %m: record response with no record written");

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind mw_wr_mgr mw_wr_mgr_chk #(
    .MAX_OUT(MAX_OUT)
) u_mw_wr_mgr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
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
    .s_wb_valid      (s_wb_valid),
    .s_wb_ready      (s_wb_ready),
    .s_wb_addr       (s_wb_addr),
    .s_wb_len        (s_wb_len),
    .s_wb_last_of_job(s_wb_last_of_job),
    .s_wbd_valid     (s_wbd_valid),
    .s_wbd_ready     (s_wbd_ready),
    .s_wbd_data      (s_wbd_data),
    .s_wbd_strb      (s_wbd_strb),
    .s_wbd_last      (s_wbd_last),
    .s_rec_valid     (s_rec_valid),
    .s_rec_ready     (s_rec_ready),
    .s_rec_addr      (s_rec_addr),
    .s_rec_data      (s_rec_data),
    .m_rec_bvalid    (m_rec_bvalid),
    .m_rec_berr      (m_rec_berr),
    .wr_busy         (wr_busy),
    .wr_error        (wr_error),
    .wr_err_addr     (wr_err_addr),
    .wr_clear        (wr_clear),
    .job_id          (job_id),
    .axi_attr        (axi_attr),
    .idle            (idle),
    .abort           (mw_spmv_top.abort)
);
