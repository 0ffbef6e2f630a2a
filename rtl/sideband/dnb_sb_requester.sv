// dnb_sb_requester: remote register access, requester side (lclk): the local mailbox.
//
// Function: takes one mailbox access per mbox_go. With sb_up = 0 it ends at once with
//   MBOX_NO_SIDEBAND. Otherwise it steps the tag (8-bit counter, one step per request),
//   loads the timer with remote_timeout and hands REG_RD_REQ or REG_WR_REQ (tag, strobes, address,
//   write data) to a one-entry output register toward the REGREQ transmit queue; the message stays
//   offered there until the queue takes it, even if the access has ended meanwhile. Every REGCPL
//   at the head of its queue is popped at once: one whose tag and code match the outstanding
//   request ends it with MBOX_OK, or MBOX_REMOTE_ERROR when its error bit is set
//   (ERR_REMOTE_ERROR, context address); any other is discarded. Timer expiry ends it with
//   MBOX_TIMEOUT (ERR_REMOTE_TIMEOUT, context address); the tag is not used again for it. A
//   remote_timeout of 0 at mbox_go never expires (register map, "Timers"): the access then ends
//   only with its completion.
// Latency: mbox_done is a one-cycle pulse, 1 cycle after mbox_go (no sideband), after the cycle
//   in which the matching completion is at the queue head, or after remote_timeout + 1 cycles.
//   mbox_rsp is registered and holds until the next mbox_done. The request reaches the queue 2
//   cycles after mbox_go.
// Handshakes: one access at a time (the register block's BUSY rule); mbox_go while busy is
//   ignored. req_tx valid/ready holds valid and data until taken; cpl_rx_ready = cpl_rx_valid.
module dnb_sb_requester (
    // Clock and reset (lclk)
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    // Mailbox (register block)
    input  logic                                                    mbox_go,
    input  dnb_reg_pkg::mbox_req_t                                  mbox_req,
    output logic                                                    mbox_done,
    output dnb_reg_pkg::mbox_rsp_t                                  mbox_rsp,
    // Sideband state and timeout
    input  logic                                                    sb_up,
    input  logic                   [      dnb_reg_pkg::TIMER_W-1:0] remote_timeout,
    // REGREQ transmit queue
    output logic                                                    req_tx_valid,
    input  logic                                                    req_tx_ready,
    output dnb_pkg::sb_msg_t                                        req_tx_msg,
    // REGCPL receive queue head
    input  logic                                                    cpl_rx_valid,
    input  dnb_pkg::sb_msg_t                                        cpl_rx_msg,
    output logic                                                    cpl_rx_ready,
    // Error report (one-cycle pulse)
    output logic                                                    err_valid,
    output dnb_reg_pkg::err_code_e                                  err_code,
    output logic                   [dnb_reg_pkg::ERR_CONTEXT_W-1:0] err_context
);

  import dnb_reg_pkg::*;

  import dnb_sb_pkg::req_state_e;
  import dnb_sb_pkg::REQ_IDLE;
  import dnb_sb_pkg::REQ_SEND;
  import dnb_sb_pkg::REQ_WAIT;
  import dnb_sb_pkg::REQ_RSVD;

  localparam int TAG_W = dnb_sb_pkg::REG_TAG_W;

  req_state_e                         state_q;
  req_state_e                         state_d;
  mbox_req_t                          req_q;
  logic                 [  TAG_W-1:0] tag_q;
  logic                 [  TAG_W-1:0] tag_d;
  logic                 [TIMER_W-1:0] timer_q;
  logic                 [TIMER_W-1:0] timer_d;
  logic                               no_timeout_q;
  logic                               start;
  logic                               refuse;
  logic                               expired;
  logic                               handoff;
  dnb_pkg::sb_msg_t                   req_msg;
  dnb_phy_pkg::sb_hdr_t               req_hdr;
  logic                 [        7:0] cpl_code;
  (* maybe_unused *)logic                               unused_cpl_bits;
  logic                               cpl_match;
  logic                               cpl_error;
  logic                               finish;
  mbox_rsp_t                          rsp_d;
  mbox_rsp_t                          rsp_q;
  logic                               done_q;
  logic                               out_valid_q;
  logic                               out_valid_d;
  dnb_pkg::sb_msg_t                   out_msg_q;
  logic                               err_valid_q;
  logic                               err_valid_d;
  err_code_e                          err_code_q;
  err_code_e                          err_code_d;

  assign start = (state_q == REQ_IDLE) && mbox_go && sb_up;
  assign refuse = (state_q == REQ_IDLE) && mbox_go && !sb_up;
  assign expired = (timer_q == '0) && !no_timeout_q;
  assign handoff = (state_q == REQ_SEND) && !out_valid_q && !expired;

  // Tag: one step per request, so a request never reuses the tag of the one before it
  assign tag_d = start ? tag_q + 1'b1 : tag_q;

  // Output register: loaded at the handoff, emptied when the queue takes the message
  assign out_valid_d = handoff || (out_valid_q && !req_tx_ready);

  // ---------------------------------------------------------------------------------------------
  // Request message: REGREQ, attempt 0; the engine fills sb_module
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    req_hdr = '0;
    req_hdr.msg_class = dnb_pkg::SB_CLS_REGREQ;
    req_hdr.has_data = req_q.write;
    req_hdr.code = req_q.write ? dnb_phy_pkg::REG_WR_REQ : dnb_phy_pkg::REG_RD_REQ;
    req_msg.hdr = req_hdr;
    req_msg.hdr[dnb_phy_pkg::SBH_TAG_LSB+:TAG_W] = tag_q;
    req_msg.hdr[dnb_phy_pkg::SBH_STRB_LSB+:REG_STRB_W] = req_q.write ? req_q.strb : '0;
    req_msg.hdr[dnb_phy_pkg::SBH_ADDR_LSB+:dnb_pkg::REG_ADDR_W] = req_q.addr;
    req_msg.data = '0;
    req_msg.data[dnb_pkg::REG_DATA_W-1:0] = req_q.write ? req_q.wdata : '0;
    req_msg.has_data = req_q.write;
  end

  // ---------------------------------------------------------------------------------------------
  // Completion match (head of the REGCPL queue, popped every cycle it is valid)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    cpl_code = cpl_rx_msg.hdr[dnb_sb_pkg::HDR_CODE_LSB+:dnb_sb_pkg::HDR_CODE_W];
    cpl_error = cpl_rx_msg.hdr[dnb_phy_pkg::SBH_STATUS_LSB];
    cpl_match = (state_q == REQ_WAIT) && cpl_rx_valid &&
        (cpl_rx_msg.hdr[dnb_phy_pkg::SBH_TAG_LSB+:TAG_W] == tag_q) &&
        (cpl_code == (req_q.write ? dnb_phy_pkg::REG_WR_CPL : dnb_phy_pkg::REG_RD_CPL));
  end

  assign cpl_rx_ready = cpl_rx_valid;

  // Fields a completion carries that the match does not need (class, module, attempt, address,
  // has_data: the receive checks already tied has_data to the code).
  assign unused_cpl_bits = ^{cpl_rx_msg.hdr[63:dnb_phy_pkg::SBH_STATUS_LSB+1],
                             cpl_rx_msg.hdr[dnb_phy_pkg::SBH_TAG_LSB-1:dnb_sb_pkg::HDR_CODE_LSB+8],
                             cpl_rx_msg.hdr[dnb_sb_pkg::HDR_CODE_LSB-1:0],
                             cpl_rx_msg.data[63:dnb_pkg::REG_DATA_W], cpl_rx_msg.has_data};

  // ---------------------------------------------------------------------------------------------
  // Access state, timer and outcome
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d     = state_q;
    timer_d     = (timer_q == '0) ? '0 : timer_q - 1'b1;
    finish      = 1'b0;
    rsp_d       = rsp_q;
    err_valid_d = 1'b0;
    err_code_d  = err_code_q;
    case (state_q)
      REQ_IDLE: begin
        if (start) begin
          state_d = REQ_SEND;
          timer_d = remote_timeout;
        end else if (refuse) begin
          finish       = 1'b1;
          rsp_d.status = MBOX_NO_SIDEBAND;
          rsp_d.rdata  = '0;
        end
      end
      REQ_SEND, REQ_WAIT: begin
        if (handoff) begin
          state_d = REQ_WAIT;
        end
        if (cpl_match) begin
          state_d      = REQ_IDLE;
          finish       = 1'b1;
          rsp_d.status = cpl_error ? MBOX_REMOTE_ERROR : MBOX_OK;
          rsp_d.rdata  = (req_q.write || cpl_error) ? '0 : cpl_rx_msg.data[dnb_pkg::REG_DATA_W-1:0];
          err_valid_d  = cpl_error;
          err_code_d   = ERR_REMOTE_ERROR;
        end else if (expired) begin
          state_d      = REQ_IDLE;
          finish       = 1'b1;
          rsp_d.status = MBOX_TIMEOUT;
          rsp_d.rdata  = '0;
          err_valid_d  = 1'b1;
          err_code_d   = ERR_REMOTE_TIMEOUT;
        end
      end
      REQ_RSVD: state_d = REQ_IDLE;
      default:  state_d = REQ_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= REQ_IDLE;
      timer_q     <= '0;
      tag_q       <= '0;
      done_q      <= 1'b0;
      rsp_q       <= '0;
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
      out_valid_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      timer_q     <= timer_d;
      done_q      <= finish;
      rsp_q       <= rsp_d;
      err_valid_q <= err_valid_d;
      err_code_q  <= err_code_d;
      tag_q       <= tag_d;
      out_valid_q <= out_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      req_q <= mbox_req;
    end
  end

  // The timeout value of the access is fixed at its start.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      no_timeout_q <= 1'b0;
    end else if (start) begin
      no_timeout_q <= (remote_timeout == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      out_msg_q <= req_msg;
    end
  end

  assign req_tx_valid = out_valid_q;
  assign req_tx_msg   = out_msg_q;
  assign mbox_done    = done_q;
  assign mbox_rsp     = rsp_q;
  assign err_valid    = err_valid_q;
  assign err_code     = err_code_q;
  assign err_context  = ERR_CONTEXT_W'(req_q.addr);

endmodule
