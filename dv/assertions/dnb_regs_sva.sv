// dnb_regs_sva: bound checker of the register block dnb_regs.
//
// Checks, in pclk: the APB4 phases of the requester (SETUP followed by ACCESS, signals held until
//   PREADY) and of the completer (PREADY only in ACCESS and never in its first cycle, PSLVERR only
//   with PREADY, PRDATA 0 on a refused read, PREADY and irq low after reset); one access in flight
//   on the register access crossing (a request is launched only when no completion is owed, and a
//   completion is taken only when one is owed); irq equals the lclk interrupt level of two pclk
//   cycles before. In lclk: the register access bus rules of both hosts (request held until
//   ready, one request in flight per host, one response per request) and one access in flight in
//   the register file; a remote access to the mailbox range is refused; IRQ_STATUS bits follow
//   the W1C and W1S rules (a set wins over a clear in the same cycle, no bit changes otherwise);
//   FERR_STATUS VALID and MORE and MBOX_STATUS DONE follow theirs; the interrupt level is the OR of
//   IRQ_PENDING one cycle before; the mailbox pulses and request obey the BUSY rule.
// Coverage (lclk): the outcome of every mailbox access (read or write x ERR_CODE) and every
//   interrupt cause that fires (one bin per IRQ_STATUS bit).
// Attached with the bind at the end of this file.
module dnb_regs_sva (
    // pclk
    input logic                                                 pclk,
    input logic                                                 p_rst_n,
    input logic                                                 px_rst_n,
    input logic                                                 apb_psel,
    input logic                                                 apb_penable,
    input logic                                                 apb_pwrite,
    input logic                   [    dnb_pkg::REG_ADDR_W-1:0] apb_paddr,
    input logic                   [    dnb_pkg::REG_DATA_W-1:0] apb_pwdata,
    input logic                   [dnb_reg_pkg::REG_STRB_W-1:0] apb_pstrb,
    input logic                                                 apb_pready,
    input logic                   [    dnb_pkg::REG_DATA_W-1:0] apb_prdata,
    input logic                                                 apb_pslverr,
    input logic                                                 irq,
    input logic                                                 xreq_launch,
    input logic                                                 xrsp_take,
    // lclk
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 irq_level,
    input logic                   [dnb_regs_pkg::NUM_HOSTS-1:0] req_valid,
    input logic                   [dnb_regs_pkg::NUM_HOSTS-1:0] req_ready,
    input logic                   [dnb_regs_pkg::NUM_HOSTS-1:0] rsp_valid,
    input logic                                                 rsp_err,
    input logic                                                 r_req_write,
    input logic                   [    dnb_pkg::REG_ADDR_W-1:0] r_req_addr,
    input logic                   [    dnb_pkg::REG_DATA_W-1:0] r_req_wdata,
    input logic                   [dnb_reg_pkg::REG_STRB_W-1:0] r_req_wstrb,
    input dnb_regs_pkg::reg_wr_t                                wr,
    input logic                   [   dnb_reg_pkg::NUM_IRQ-1:0] irq_cause,
    input dnb_regs_pkg::word_t                                  irq_status,
    input dnb_regs_pkg::word_t                                  irq_enable,
    input dnb_regs_pkg::word_t                                  irq_pending,
    input logic                                                 ferr_capture,
    input dnb_regs_pkg::word_t                                  ferr_status,
    input logic                                                 mbox_busy,
    input logic                                                 mbox_go,
    input dnb_reg_pkg::mbox_req_t                               mbox_req,
    input logic                                                 mbox_done,
    input logic                                                 mbox_done_event,
    input dnb_reg_pkg::mbox_rsp_t                               mbox_rsp,
    input dnb_regs_pkg::word_t                                  mbox_status
);

  import dnb_regs_pkg::*;

  localparam int NI = dnb_reg_pkg::NUM_IRQ;
  localparam int REMOTE = int'(HOST_REMOTE);

  // Checks start once each domain has been seen in reset: before that, the reset synchronizers
  // themselves may still hold their random initial values. (Verification-only initial values.)
  logic p_armed;
  logic l_armed;

  initial begin
    p_armed = 1'b0;
    l_armed = 1'b0;
  end

  always @(posedge pclk) begin
    if (!p_rst_n) begin
      p_armed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      l_armed <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB4 (pclk)
  // ---------------------------------------------------------------------------------------------

  a_apb_setup_then_access :
  assert property (@(posedge pclk) disable iff (!p_armed || !p_rst_n) (apb_psel && !apb_penable) |=>
                   (apb_psel && apb_penable));

  a_apb_held_until_ready :
  assert property (@(posedge pclk) disable iff (!p_armed || !p_rst_n) (
                   apb_psel && apb_penable && !apb_pready) |=> (apb_psel && apb_penable && $stable(
      {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb}
  )));

  a_apb_ready_in_access :
  assert property (
      @(posedge pclk) disable iff (!p_armed || !p_rst_n) apb_pready |-> (apb_psel && apb_penable));

  a_apb_wait_state :
  assert property (
      @(posedge pclk) disable iff (!p_armed || !p_rst_n) (apb_psel && apb_penable && $past(
      apb_psel && !apb_penable
  )) |-> !apb_pready);

  a_apb_slverr_with_ready :
  assert property (@(posedge pclk) disable iff (!p_armed || !p_rst_n) apb_pslverr |-> apb_pready);

  a_apb_refused_read_zero :
  assert property (@(posedge pclk) disable iff (!p_armed || !p_rst_n) (
                   apb_pready && apb_pslverr && !apb_pwrite) |-> (apb_prdata == '0));

  a_apb_ready_low_after_reset :
  assert property (@(posedge pclk) !p_rst_n |=> !apb_pready);

  a_irq_low_after_reset :
  assert property (@(posedge pclk) !px_rst_n |=> !irq);

  // One access in flight on the crossing: a launch owes one completion; only an owed completion
  // is taken. The count restarts with the crossing reset.
  logic owed_q;

  always_ff @(posedge pclk) begin
    if (!px_rst_n || !p_rst_n) begin
      owed_q <= 1'b0;
    end else if (xreq_launch) begin
      owed_q <= 1'b1;
    end else if (xrsp_take) begin
      owed_q <= 1'b0;
    end
  end

  a_xing_one_in_flight :
  assert property (
      @(posedge pclk) disable iff (!p_armed || !px_rst_n || !p_rst_n) xreq_launch |-> !owed_q);

  a_xing_completion_owed :
  assert property (
      @(posedge pclk) disable iff (!p_armed || !px_rst_n || !p_rst_n) xrsp_take |-> owed_q);

  a_irq_follows_level :
  assert property (@(posedge pclk) disable iff (!p_armed) (px_rst_n && $past(
      px_rst_n
  ) && $past(
      px_rst_n, 2
  )) |-> (irq == $past(
      irq_level, 2
  )));

  // ---------------------------------------------------------------------------------------------
  // Register access bus (lclk)
  // ---------------------------------------------------------------------------------------------

  a_remote_req_held :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (
                   req_valid[REMOTE] && !req_ready[REMOTE]) |=> (req_valid[REMOTE] && $stable(
      {r_req_write, r_req_addr, r_req_wdata, r_req_wstrb}
  )));

  a_ready_only_with_valid :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (req_ready & ~req_valid) == '0);

  a_ready_one_hot :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) $onehot0(req_ready));

  a_rsp_one_hot :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) $onehot0(rsp_valid));

  logic [NUM_HOSTS-1:0] host_owed_q;
  logic                 file_busy_q;
  logic                 remote_refused_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_owed_q <= '0;
      file_busy_q <= 1'b0;
    end else begin
      host_owed_q <= (host_owed_q | (req_valid & req_ready)) & ~rsp_valid;
      if ((req_valid & req_ready) != '0) begin
        file_busy_q <= 1'b1;
      end else if (rsp_valid != '0) begin
        file_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid[REMOTE] && req_ready[REMOTE]) begin
      remote_refused_q <= !dnb_reg_pkg::remote_allowed(r_req_addr);
    end
  end

  // The next access may be accepted in the cycle in which the previous response is delivered.
  a_one_access_in_file :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) ((req_valid & req_ready) != '0)
                   |-> (!file_busy_q || (rsp_valid != '0)));

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_host_one_in_flight :
    assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (req_valid[h] && req_ready[h])
                     |-> !host_owed_q[h]);
    a_host_rsp_owed :
    assert
        property (@(posedge clk) disable iff (!l_armed || !rst_n) rsp_valid[h] |-> host_owed_q[h]);
  end

  a_remote_mailbox_refused :
  assert property (@(posedge clk) disable
                   iff (!l_armed || !rst_n) (rsp_valid[REMOTE] && remote_refused_q) |-> rsp_err);

  // ---------------------------------------------------------------------------------------------
  // IRQ_STATUS: W1C with set-wins, W1S through IRQ_SET and the causes; level
  // ---------------------------------------------------------------------------------------------

  logic [NI-1:0] irq_w1c;
  logic [NI-1:0] irq_w1s;
  logic [NI-1:0] irq_set;

  assign irq_w1c = wr_hit(wr.sel, dnb_reg_pkg::ADDR_IRQ_STATUS) ? NI'(wr.data & wr.mask) : '0;
  assign irq_w1s = wr_hit(wr.sel, dnb_reg_pkg::ADDR_IRQ_SET) ? NI'(wr.data & wr.mask) : '0;
  // Reserved cause bits are never set (a_irq_reserved_zero checks that they stay 0).
  assign irq_set = (irq_cause | irq_w1s) & NI'(dnb_reg_pkg::IRQ_MASK);

  for (genvar b = 0; b < NI; b++) begin : g_irq_bit
    a_irq_set_wins :
    assert property (@(posedge clk) disable iff (!l_armed || !rst_n) irq_set[b] |=> irq_status[b]);
    a_irq_w1c_clears :
    assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (irq_w1c[b] && !irq_set[b]) |=>
                     !irq_status[b]);
    a_irq_holds_one :
    assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (irq_status[b] && !irq_w1c[b])
                     |=> irq_status[b]);
    a_irq_holds_zero :
    assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (!irq_status[b] && !irq_set[b])
                     |=> !irq_status[b]);
  end

  a_irq_reserved_zero :
  assert property (@(posedge clk) disable iff (
                   !l_armed || !rst_n) ((irq_status | irq_enable) & ~dnb_reg_pkg::IRQ_MASK) == '0);

  a_irq_pending :
  assert property (
      @(posedge clk) disable iff (!l_armed || !rst_n) irq_pending == (irq_status & irq_enable));

  a_irq_level_or :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) 1'b1 |=> (irq_level == ($past(
      irq_pending
  ) != '0)));

  // ---------------------------------------------------------------------------------------------
  // FERR_STATUS and MBOX_STATUS
  // ---------------------------------------------------------------------------------------------

  localparam int F_VALID = dnb_reg_pkg::FERR_STATUS_VALID_LSB;
  localparam int F_MORE = dnb_reg_pkg::FERR_STATUS_MORE_LSB;
  localparam int M_BUSY = dnb_reg_pkg::MBOX_STATUS_BUSY_LSB;
  localparam int M_DONE = dnb_reg_pkg::MBOX_STATUS_DONE_LSB;

  logic ferr_w1c_valid;
  logic mbox_w1c_done;
  logic mbox_start;

  assign ferr_w1c_valid = wr_hit(
      wr.sel, dnb_reg_pkg::ADDR_FERR_STATUS
  ) && wr.data[F_VALID] && wr.mask[F_VALID];
  assign mbox_start = wr_hit(
      wr.sel, dnb_reg_pkg::ADDR_MBOX_CMD
  ) && ((wr.data[1:0] & wr.mask[1:0]) != '0);
  assign mbox_w1c_done = wr_hit(
      wr.sel, dnb_reg_pkg::ADDR_MBOX_STATUS
  ) && wr.data[M_DONE] && wr.mask[M_DONE];

  a_ferr_capture_sets_valid :
  assert property (
      @(posedge clk) disable iff (!l_armed || !rst_n) ferr_capture |=> ferr_status[F_VALID]);

  a_ferr_valid_rises_by_capture :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) $rose(
      ferr_status[F_VALID]
  ) |-> $past(
      ferr_capture
  ));

  a_ferr_valid_holds :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (
                   ferr_status[F_VALID] && !ferr_w1c_valid) |=> ferr_status[F_VALID]);

  a_ferr_w1c_rearms :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (ferr_w1c_valid && !ferr_capture)
                   |=> (!ferr_status[F_VALID] && !ferr_status[F_MORE]));

  // MORE rises for an error after the capture or beside it in the capture cycle.
  a_ferr_more_needs_valid :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) $rose(
      ferr_status[F_MORE]
  ) |-> $past(
      ferr_status[F_VALID] || ferr_capture
  ));

  a_mbox_done_sets :
  assert property (
      @(posedge clk) disable iff (!l_armed || !rst_n) mbox_done_event |=> mbox_status[M_DONE]);

  a_mbox_done_holds :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (
                   mbox_status[M_DONE] && !mbox_w1c_done && !mbox_start) |=> mbox_status[M_DONE]);

  a_mbox_busy_bit :
  assert
      property (@(posedge clk) disable iff (!l_armed || !rst_n) mbox_status[M_BUSY] == mbox_busy);

  // ---------------------------------------------------------------------------------------------
  // Mailbox hand-over
  // ---------------------------------------------------------------------------------------------

  a_mbox_go_starts :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) mbox_go |-> (mbox_busy && $past(
      !mbox_busy
  )));

  a_mbox_go_pulse :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) mbox_go |=> !mbox_go);

  a_mbox_done_while_busy :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) mbox_done |-> mbox_busy);

  a_mbox_req_stable :
  assert property (@(posedge clk) disable iff (!l_armed || !rst_n) (mbox_busy && $past(
      mbox_busy
  )) |-> $stable(
      mbox_req
  ));

  a_mbox_done_event :
  assert property (
      @(posedge clk) disable iff (!l_armed || !rst_n) mbox_done_event == (mbox_done && mbox_busy));

  // ---------------------------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------------------------

  logic                      cov_write;
  dnb_reg_pkg::mbox_status_e cov_outcome;
  int                        cov_cause;

  covergroup cg_mbox;
    option.per_instance = 1;
    cp_dir: coverpoint cov_write {bins read = {1'b0}; bins write = {1'b1};}
    cp_outcome: coverpoint cov_outcome {
      bins ok = {dnb_reg_pkg::MBOX_OK};
      bins timeout = {dnb_reg_pkg::MBOX_TIMEOUT};
      bins remote_error = {dnb_reg_pkg::MBOX_REMOTE_ERROR};
      bins no_sideband = {dnb_reg_pkg::MBOX_NO_SIDEBAND};
    }
    x_dir_outcome: cross cp_dir, cp_outcome;
  endgroup

  covergroup cg_irq;
    option.per_instance = 1;
    cp_cause: coverpoint cov_cause {bins cause[] = {[0 : NI - 1]};}
  endgroup

  cg_mbox u_cg_mbox = new();
  cg_irq  u_cg_irq = new();

  always @(posedge clk) begin
    if (l_armed && rst_n === 1'b1) begin
      if (mbox_done_event === 1'b1) begin
        cov_write   = mbox_req.write;
        cov_outcome = mbox_rsp.status;
        u_cg_mbox.sample();
      end
      for (int i = 0; i < NI; i++) begin
        if (irq_cause[i] === 1'b1) begin
          cov_cause = i;
          u_cg_irq.sample();
        end
      end
    end
  end

endmodule

bind dnb_regs dnb_regs_sva u_dnb_regs_sva (
    .pclk           (pclk),
    .p_rst_n        (p_rst_n),
    .px_rst_n       (px_rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_pready     (apb_pready),
    .apb_prdata     (apb_prdata),
    .apb_pslverr    (apb_pslverr),
    .irq            (irq),
    .xreq_launch    (u_apb.xreq_src_valid && u_apb.xreq_src_ready),
    .xrsp_take      (u_apb.xrsp_dst_valid && u_apb.xrsp_dst_ready),
    .clk            (clk),
    .rst_n          (rst_n),
    .irq_level      (irq_level),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .rsp_valid      (rsp_valid),
    .rsp_err        (rsp_err),
    .r_req_write    (remote.req_write),
    .r_req_addr     (remote.req_addr),
    .r_req_wdata    (remote.req_wdata),
    .r_req_wstrb    (remote.req_wstrb),
    .wr             (wr),
    .irq_cause      (irq_cause),
    .irq_status     (rd_irq_status),
    .irq_enable     (rd_irq_enable),
    .irq_pending    (rd_irq_pending),
    .ferr_capture   (ferr_capture),
    .ferr_status    (rd_ferr_status),
    .mbox_busy      (mbox_busy),
    .mbox_go        (mbox_go),
    .mbox_req       (mbox_req),
    .mbox_done      (mbox_done),
    .mbox_done_event(mbox_done_event),
    .mbox_rsp       (mbox_rsp),
    .mbox_status    (rd_mbox_status)
);
