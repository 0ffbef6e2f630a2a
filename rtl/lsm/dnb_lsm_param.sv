// dnb_lsm_param: parameter exchange record of the adapter link state manager (PX1 to PX4).
// Function: records the partner's LM_PARAM_REQ (offered formats, stack ID, FDI width, pools, RDI
//   width code) and the format its LM_PARAM_RSP selected, computes the local selection from the
//   two offers (PX2), flags a response whose selection differs (PX3) and derives the granule G of
//   the 68-byte gearbox (TG1: the larger of the two RDI widths) and the FEC agreement (PX5: FEC
//   in use when both dies ask for it, local_fec and the partner's bit). It also builds the data
//   word of the local LM_PARAM_REQ. clear starts a new exchange. The partner record reads 0
//   while partner_valid is 0.
// Latency: recorded values and the selection are valid the cycle after the record strobe.
// Handshakes: none.
module dnb_lsm_param #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE
) (
    // Clock and reset
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // Exchange control
    input  logic                                                 clear,
    input  logic                                                 record_req,
    // The reserved bits of the partner's data are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dnb_lsm_pkg::lm_param_t                               req_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 record_rsp,
    input  logic                   [    dnb_pkg::FMT_MASK_W-1:0] rsp_formats,
    // Local offer and stack ID (register block)
    input  logic                   [    dnb_pkg::FMT_MASK_W-1:0] local_mask,
    input  logic                                                 local_stack_id,
    input  logic                                                 local_fec,
    // Partner record
    output logic                                                 partner_valid,
    output logic                   [    dnb_pkg::FMT_MASK_W-1:0] partner_formats,
    output logic                                                 partner_stack_id,
    output dnb_pkg::credits_t                                    partner_pools,
    output logic                   [dnb_lsm_pkg::RDI_CODE_W-1:0] gran_code,
    output logic                                                 sel_fec,
    // Selection and the partner's response
    output logic                                                 rsp_valid,
    output logic                   [    dnb_pkg::FMT_MASK_W-1:0] sel_mask,
    output logic                                                 rsp_mismatch,
    // Data of the local LM_PARAM_REQ (an LM_PARAM_RSP replaces the formats by the selection)
    output dnb_lsm_pkg::lm_param_t                               own_data
);

  import dnb_pkg::*;
  import dnb_lsm_pkg::*;

  localparam logic [RDI_CODE_W-1:0] LOCAL_CODE = RDI_CODE_W'(rdi_code(CFG));
  localparam logic LOCAL_FDI_256 = (CFG.fdi_bytes == F256_BYTES);
  localparam logic [RDI_CODE_W-1:0] CODE_MAX = RDI_CODE_W'(RDI_CODE_MAX);
  localparam credits_t LOCAL_POOLS = '{
      strm_data: CREDIT_W'(CFG.pool_strm_data),
      rsp_data: CREDIT_W'(CFG.pool_rsp_data),
      rsp_hdr: CREDIT_W'(CFG.pool_rsp_hdr),
      rreq_hdr: CREDIT_W'(CFG.pool_rreq_hdr),
      wreq_data: CREDIT_W'(CFG.pool_wreq_data),
      wreq_hdr: CREDIT_W'(CFG.pool_wreq_hdr)
  };

  logic                      valid_q;
  logic     [FMT_MASK_W-1:0] formats_q;
  logic                      stack_id_q;
  logic                      fdi_256_q;
  logic                      fec_q;
  credits_t                  pools_q;
  logic     [RDI_CODE_W-1:0] code_q;
  logic                      rsp_valid_q;
  logic     [FMT_MASK_W-1:0] rsp_fmt_q;
  logic     [RDI_CODE_W-1:0] partner_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q     <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      if (clear) begin
        valid_q <= 1'b0;
      end else if (record_req) begin
        valid_q <= 1'b1;
      end
      if (clear) begin
        rsp_valid_q <= 1'b0;
      end else if (record_rsp) begin
        rsp_valid_q <= 1'b1;
      end
    end
  end

  // Recorded values: datapath, loaded by the strobes, read only while their valid bit is set.
  always_ff @(posedge clk) begin
    if (record_req) begin
      formats_q  <= req_data.formats;
      stack_id_q <= req_data.stack_id;
      fdi_256_q  <= req_data.fdi_256;
      fec_q      <= req_data.fec;
      pools_q    <= req_data.pools;
      code_q     <= req_data.rdi_code;
    end
    if (record_rsp) begin
      rsp_fmt_q <= rsp_formats;
    end
  end

  // A reserved RDI width code above the widest RDI counts as the widest.
  assign partner_code = (code_q > CODE_MAX) ? CODE_MAX : code_q;

  // The partner's fields read 0 while no LM_PARAM_REQ is recorded (after reset and from the start
  // of each exchange): the recorded values are datapath registers without reset.
  assign partner_valid = valid_q;
  assign partner_formats = valid_q ? formats_q : '0;
  assign partner_stack_id = valid_q && stack_id_q;
  assign partner_pools = valid_q ? pools_q : '0;
  assign gran_code = (partner_code > LOCAL_CODE) ? partner_code : LOCAL_CODE;
  // PX5: FEC only when both dies ask (the bit is set by a die only with F256 offered).
  assign sel_fec = valid_q && local_fec && fec_q;
  assign rsp_valid = rsp_valid_q;
  assign sel_mask = fmt_select(local_mask & CFG.formats, formats_q, fdi_256_q == LOCAL_FDI_256);
  assign rsp_mismatch = valid_q && rsp_valid_q && (rsp_fmt_q != sel_mask);

  always_comb begin
    own_data          = '0;
    own_data.rdi_code = LOCAL_CODE;
    own_data.pools    = LOCAL_POOLS;
    own_data.fdi_256  = LOCAL_FDI_256;
    own_data.stack_id = local_stack_id;
    own_data.fec      = local_fec;
    own_data.formats  = local_mask & CFG.formats;
  end

endmodule
