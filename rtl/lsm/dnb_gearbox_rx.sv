// dnb_gearbox_rx: receive gearbox of the adapter, RDI words back to whole flits.
// Function: F256 (TG5) and Raw (RW1): N = size / rdi_bytes words make one flit or beat, low
//   bytes first, counted from offset 0; the flit is presented in the cycle its last word arrives
//   (N = 1 at Baseband-DFE: the word is the flit, combinationally). Its framing flag is the OR of
//   its words' pl_frame_err. F68 (TG3, TG4): dnb_gearbox_f68_rx cuts flits with PDS realignment
//   and RESYNC and checks their CRC; its result goes with the flit (rx_flit_crc_bad), so that
//   the retry engine does not check F68 flits again. run low (link not receiving) drops any
//   partial flit and returns to offset 0.
// Latency: F256 and Raw add no cycle; F68 adds four (ring, cut register, CRC check).
// Handshakes: none; RDI words and flits without backpressure, at most one flit per cycle.
module dnb_gearbox_rx #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int RDI_W = dnb_pkg::rdi_bytes(CFG) * 8
) (
    // Clock and reset
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Control from the LSM
    input  dnb_pkg::flit_fmt_e                               fmt,
    input  logic                                             run,
    input  logic               [dnb_lsm_pkg::RDI_CODE_W-1:0] gran_code,
    // RDI receive words
    input  logic                                             pl_valid,
    input  logic               [                  RDI_W-1:0] pl_data,
    input  logic                                             pl_frame_err,
    // Flit stream toward the retry engine (whole flits), no backpressure
    output logic                                             rx_flit_valid,
    output logic               [    dnb_lsm_pkg::FLIT_W-1:0] rx_flit,
    output logic                                             rx_flit_err,
    output logic                                             rx_flit_crc_bad,
    // Status and event (F68)
    output logic                                             resync,
    output logic                                             evt_overflow
);

  import dnb_pkg::*;
  import dnb_lsm_pkg::*;

  localparam bit HAS_F256 = (CFG.formats & FMT_MASK_F256) != '0;
  localparam bit HAS_F68 = (CFG.formats & FMT_MASK_F68) != '0;
  localparam bit HAS_RAW = (CFG.formats & FMT_MASK_RAW) != '0;
  localparam int R_BYTES = rdi_bytes(CFG);
  localparam int N_F256 = HAS_F256 ? F256_BYTES / R_BYTES : 1;
  localparam int N_RAW = (HAS_RAW && CFG.fdi_bytes >= R_BYTES) ? CFG.fdi_bytes / R_BYTES : 1;
  localparam int N_MAX = (N_F256 > N_RAW) ? N_F256 : N_RAW;
  localparam int SEG_W = clog2_min1(N_MAX);
  localparam logic [SEG_W-1:0] LAST_F256 = SEG_W'(N_F256 - 1);
  localparam logic [SEG_W-1:0] LAST_RAW = SEG_W'(N_RAW - 1);
  localparam logic [SEG_W-1:0] LAST_MAX = SEG_W'(N_MAX - 1);
  localparam logic [SEG_W-1:0] SEG_ONE = SEG_W'(1);

  if (cfg_error(CFG) != 0) begin : g_bad_cfg
    $error("dnb_gearbox_rx: illegal configuration (cfg_error %0d)", cfg_error(CFG));
  end
  if (R_BYTES > F256_BYTES) begin : g_bad_rdi
    $error("dnb_gearbox_rx: RDI words wider than 256 bytes are not supported");
  end
  if (HAS_RAW && CFG.fdi_bytes < R_BYTES) begin : g_bad_raw
    $error("dnb_gearbox_rx: Raw needs fdi_bytes >= rdi_bytes");
  end

  logic              seg_fmt;
  logic              seg_run;
  logic              seg_valid;
  logic              seg_err;
  logic [FLIT_W-1:0] seg_flit;

  logic              f68_fmt;
  logic              f68_valid;
  logic [ F68_W-1:0] f68_flit;
  logic              f68_err;
  logic              f68_crc_bad;

  // -------------------------------------------------------------------------------------------
  // F256 and Raw: word assembly
  // -------------------------------------------------------------------------------------------

  assign seg_fmt = (HAS_F256 && (fmt == FMT_F256)) || (HAS_RAW && (fmt == FMT_RAW));
  assign seg_run = run && seg_fmt;

  if (N_MAX > 1) begin : g_assemble
    logic                        seg_last;
    logic [SEG_W-1:0]            seg_q;
    logic [SEG_W-1:0]            seg_d;
    logic                        err_acc_q;
    logic [N_MAX-2:0][RDI_W-1:0] part_q;

    always_comb begin
      if (HAS_F256 && (fmt == FMT_F256)) begin
        seg_last = seg_q == LAST_F256;
      end else begin
        seg_last = seg_q == LAST_RAW;
      end
    end

    always_comb begin
      seg_d = seg_q;
      if (pl_valid) begin
        seg_d = seg_last ? '0 : seg_q + SEG_ONE;
      end
      if (!seg_run) begin
        seg_d = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seg_q     <= '0;
        err_acc_q <= 1'b0;
      end else begin
        seg_q <= seg_d;
        if (!seg_run || (pl_valid && seg_last)) begin
          err_acc_q <= 1'b0;
        end else if (pl_valid) begin
          err_acc_q <= err_acc_q || pl_frame_err;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (seg_run && pl_valid && !seg_last) begin
        part_q[seg_q] <= pl_data;
      end
    end

    // The last word goes straight into the flit; the earlier ones come from the part register.
    always_comb begin
      seg_flit = '0;
      for (int k = 0; k < N_MAX - 1; k++) begin
        if (SEG_W'(unsigned'(k)) == seg_q) begin
          seg_flit[k*RDI_W+:RDI_W] = pl_data;
        end else if (SEG_W'(unsigned'(k)) < seg_q) begin
          seg_flit[k*RDI_W+:RDI_W] = part_q[k];
        end
      end
      if (seg_q == LAST_MAX) begin
        seg_flit[(N_MAX-1)*RDI_W+:RDI_W] = pl_data;
      end
    end

    assign seg_valid = seg_run && pl_valid && seg_last;
    assign seg_err   = err_acc_q || pl_frame_err;
  end else begin : g_direct
    assign seg_valid = seg_run && pl_valid;
    assign seg_err   = pl_frame_err;
    always_comb begin
      seg_flit            = '0;
      seg_flit[RDI_W-1:0] = pl_data;
    end
  end

  // -------------------------------------------------------------------------------------------
  // F68: ring, cut and resynchronisation
  // -------------------------------------------------------------------------------------------

  assign f68_fmt = HAS_F68 && (fmt == FMT_F68);

  if (HAS_F68) begin : g_f68
    dnb_gearbox_f68_rx #(
        .CFG(CFG)
    ) u_f68_rx (
        .clk         (clk),
        .rst_n       (rst_n),
        .run         (run && f68_fmt),
        .gran_code   (gran_code),
        .pl_valid    (pl_valid),
        .pl_data     (pl_data),
        .pl_frame_err(pl_frame_err),
        .flit_valid  (f68_valid),
        .flit        (f68_flit),
        .flit_err    (f68_err),
        .flit_crc_bad(f68_crc_bad),
        .resync      (resync),
        .evt_overflow(evt_overflow)
    );
  end else begin : g_no_f68
    assign f68_valid    = 1'b0;
    assign f68_flit     = '0;
    assign f68_err      = 1'b0;
    assign f68_crc_bad  = 1'b0;
    assign resync       = 1'b0;
    assign evt_overflow = 1'b0;
  end

  // -------------------------------------------------------------------------------------------
  // Output selection by format (static while the link is up)
  // -------------------------------------------------------------------------------------------

  always_comb begin
    rx_flit_valid   = seg_valid;
    rx_flit         = seg_flit;
    rx_flit_err     = seg_err;
    rx_flit_crc_bad = 1'b0;
    if (f68_fmt) begin
      rx_flit_valid      = f68_valid;
      rx_flit            = '0;
      rx_flit[F68_W-1:0] = f68_flit;
      rx_flit_err        = f68_err;
      rx_flit_crc_bad    = f68_crc_bad;
    end
  end

endmodule
