// dnb_sb_engine: sideband packet engine of every module (sbclk).
//
// Function: one transmitter (dnb_sb_tx_engine) and one receiver (dnb_sb_rx_engine) per module,
//   the receive merge (dnb_sb_rx_merge) into the class queues, and the routing of the class
//   transmit queue heads: each head names its module; it goes to that module's transmitter, or
//   is discarded when it names a module that does not exist or that may not send: outside SBINIT
//   a module that is not up; in SBINIT a module whose alignment tail is not done (the LTSM sends
//   SBINIT_DONE_* on a module only after it saw that module's tail done, so only messages left
//   over from before the SBINIT entry are discarded, and none of them can block the handshake).
//   The condition must hold in two consecutive cycles, so the one-cycle skew between the
//   separately synchronized SBINIT and module-up bits at an SBINIT exit never discards. With
//   loopback each module's transmit word feeds its own receiver. The SBINIT entry (rising edge
//   of the synchronized sbinit) clears receive lock, alignment tail and packet-seen state in the
//   same cycle as sbinit_seen rises, so lclk can tell fresh status from old. A partner restart
//   on the message module (lowest up module) outside SBINIT gives partner_restart. The rising
//   edge of reset_notice starts the reset notice on every module's transmitter.
// Latency: see the transmitter, receiver and merge; status outputs are registers.
// Handshakes: txq_valid/txq_pop on the transmit queue heads (first-word-fall-through);
//   rxq_valid/rxq_ready and ev_valid/ev_ready as dnb_sb_rx_merge.
module dnb_sb_engine #(
    parameter int NM = 2
) (
    // Clock and reset (sbclk)
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Front end: serializer and deserializer words, module m in [8m+7:8m]
    output logic                  [                   NM*8-1:0] afe_sb_tx_data,
    input  logic                  [                   NM*8-1:0] afe_sb_rx_data,
    // Control from lclk, synchronized
    input  logic                                                sbinit,
    input  logic                  [                     NM-1:0] module_up,
    input  logic                                                loopback,
    input  logic                                                reset_notice,
    // Transmit queue heads (read sides of the class queues)
    input  logic                  [dnb_sb_pkg::NUM_CLASSES-1:0] txq_valid,
    input  dnb_sb_pkg::tx_entry_t [dnb_sb_pkg::NUM_CLASSES-1:0] txq_head,
    output logic                  [dnb_sb_pkg::NUM_CLASSES-1:0] txq_pop,
    // Receive queue write sides
    output logic                  [dnb_sb_pkg::NUM_CLASSES-1:0] rxq_valid,
    input  logic                  [dnb_sb_pkg::NUM_CLASSES-1:0] rxq_ready,
    output dnb_pkg::sb_msg_t                                    rxq_msg,
    // Receive events toward lclk
    output logic                                                ev_valid,
    input  logic                                                ev_ready,
    output dnb_sb_pkg::ev_t                                     ev_data,
    // Status toward lclk (registers)
    output logic                  [                     NM-1:0] rx_locked,
    output logic                  [                     NM-1:0] tx_align_done,
    output logic                  [                     NM-1:0] rx_pkt_seen,
    output logic                                                sbinit_seen,
    output logic                                                partner_restart,
    // Receiver holding register overrun (for the bound checker)
    output logic                  [                     NM-1:0] rx_overrun
);

  import dnb_sb_pkg::*;

  if ((NM < 1) || (NM > dnb_phy_pkg::PHY_MAX_MODULES)) begin : g_bad_nm
    $error("dnb_sb_engine: NM must be 1 to PHY_MAX_MODULES");
  end

  localparam int MAXM = dnb_phy_pkg::PHY_MAX_MODULES;

  logic                                    sbinit_q;
  logic                                    sbinit_rise;
  logic [         NM-1:0]                  off_now;
  logic [         NM-1:0]                  off_q;
  logic [         NM-1:0]                  disabled;
  logic [NUM_CLASSES-1:0]                  head_drop;
  logic [         NM-1:0][NUM_CLASSES-1:0] mod_req;
  logic [         NM-1:0][NUM_CLASSES-1:0] mod_pop;
  logic [         NM-1:0][            7:0] tx_word;
  logic [         NM-1:0][            7:0] rx_word;
  logic [         NM-1:0]                  restart;
  logic [         NM-1:0]                  hold_valid;
  logic [         NM-1:0]                  hold_take;
  logic [         NM-1:0][      HDR_W-1:0] hold_hdr;
  logic [         NM-1:0][     DATA_W-1:0] hold_data;
  logic [         NM-1:0]                  hold_crc_ok;
  logic [       MAXM-1:0]                  up_all;
  logic [  MOD_IDX_W-1:0]                  msg_module;
  logic                                    restart_msg;
  logic                                    restart_q;

  // ---------------------------------------------------------------------------------------------
  // SBINIT entry
  // ---------------------------------------------------------------------------------------------
  assign sbinit_rise = sbinit && !sbinit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sbinit_q <= 1'b0;
    end else begin
      sbinit_q <= sbinit;
    end
  end

  assign sbinit_seen = sbinit_q;

  // Reset notice on every module at the rising edge of the synchronized request.
  logic notice_req_q;
  logic notice_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_req_q <= 1'b0;
    end else begin
      notice_req_q <= reset_notice;
    end
  end

  assign notice_start = reset_notice && !notice_req_q;

  // ---------------------------------------------------------------------------------------------
  // Transmit queue routing
  // ---------------------------------------------------------------------------------------------
  assign off_now = sbinit ? ~tx_align_done : ~module_up;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      off_q <= '0;
    end else begin
      off_q <= off_now;
    end
  end

  assign disabled = off_now & off_q;

  always_comb begin
    head_drop = '0;
    mod_req   = '0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (txq_valid[c]) begin
        if (int'(txq_head[c].tx_module) >= NM) begin
          head_drop[c] = 1'b1;
        end else begin
          for (int m = 0; m < NM; m++) begin
            if (int'(txq_head[c].tx_module) == m) begin
              head_drop[c]  = disabled[m];
              mod_req[m][c] = !disabled[m];
            end
          end
        end
      end
    end
  end

  always_comb begin
    txq_pop = head_drop;
    for (int m = 0; m < NM; m++) begin
      txq_pop = txq_pop | mod_pop[m];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Per-module transmitter and receiver
  // ---------------------------------------------------------------------------------------------
  for (genvar m = 0; m < NM; m++) begin : g_mod
    dnb_sb_tx_engine #(
        .MODULE_IDX(m)
    ) u_tx (
        .clk         (clk),
        .rst_n       (rst_n),
        .sbinit      (sbinit),
        .sbinit_rise (sbinit_rise),
        .rx_locked   (rx_locked[m]),
        .notice_start(notice_start),
        .enabled     (module_up[m]),
        .req         (mod_req[m]),
        .head        (txq_head),
        .pop         (mod_pop[m]),
        .tx_word     (tx_word[m]),
        .align_done  (tx_align_done[m])
    );

    assign afe_sb_tx_data[8*m+:8] = tx_word[m];
    assign rx_word[m]             = loopback ? tx_word[m] : afe_sb_rx_data[8*m+:8];

    dnb_sb_rx_engine u_rx (
        .clk        (clk),
        .rst_n      (rst_n),
        .rx_word    (rx_word[m]),
        .sbinit     (sbinit),
        .sbinit_rise(sbinit_rise),
        .locked     (rx_locked[m]),
        .pkt_seen   (rx_pkt_seen[m]),
        .restart    (restart[m]),
        .overrun    (rx_overrun[m]),
        .hold_valid (hold_valid[m]),
        .hold_take  (hold_take[m]),
        .hold_hdr   (hold_hdr[m]),
        .hold_data  (hold_data[m]),
        .hold_crc_ok(hold_crc_ok[m])
    );
  end

  dnb_sb_rx_merge #(
      .NM(NM)
  ) u_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .sbinit     (sbinit),
      .rx_locked  (rx_locked),
      .module_up  (module_up),
      .hold_valid (hold_valid),
      .hold_take  (hold_take),
      .hold_hdr   (hold_hdr),
      .hold_data  (hold_data),
      .hold_crc_ok(hold_crc_ok),
      .push_valid (rxq_valid),
      .push_ready (rxq_ready),
      .push_msg   (rxq_msg),
      .ev_valid   (ev_valid),
      .ev_ready   (ev_ready),
      .ev_data    (ev_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Partner restart on the message module, outside SBINIT
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    up_all         = '0;
    up_all[NM-1:0] = module_up;
    msg_module     = lowest_module(up_all);
    restart_msg    = 1'b0;
    for (int m = 0; m < NM; m++) begin
      if (int'(msg_module) == m) begin
        restart_msg = restart[m] && module_up[m] && !sbinit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= restart_msg;
    end
  end

  assign partner_restart = restart_q;

endmodule
