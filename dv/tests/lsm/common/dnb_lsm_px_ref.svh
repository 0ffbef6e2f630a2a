// dnb_lsm_px_ref: the parameter exchange as the chapter "Die-to-die adapter", section "Parameter
// exchange", defines it, written for the test: the data word of LM_PARAM_REQ and LM_PARAM_RSP
// (PX1) and the format selection (PX2).
class dnb_lsm_px_ref;

  localparam logic [2:0] MASK_RAW = 3'b001;
  localparam logic [2:0] MASK_F68 = 3'b010;
  localparam logic [2:0] MASK_F256 = 3'b100;

  // PX1: formats [2:0], FEC [3], stack ID [4], FDI of 256 bytes [5], pools [55:8] (WREQ_HDR in
  // [15:8] up to STRM_DATA in [55:48]), RDI width code [58:56].
  static function logic [63:0] param_data(logic [2:0] formats, logic fec, logic stack_id,
                                          logic fdi_256, logic [7:0] pools[6],
                                          logic [2:0] rdi_code);
    logic [63:0] d;
    d      = '0;
    d[2:0] = formats;
    d[3]   = fec;
    d[4]   = stack_id;
    d[5]   = fdi_256;
    for (int i = 0; i < 6; i++) d[8+8*i+:8] = pools[i];
    d[58:56] = rdi_code;
    return d;
  endfunction

  // PX2: F256 if both offer it, else F68, else Raw (Raw only between equal FDI widths); 0 when
  // nothing is common.
  static function logic [2:0] select(logic [2:0] local_offer, logic [2:0] partner_offer,
                                     logic same_fdi);
    logic [2:0] common;
    common = local_offer & partner_offer;
    if (!same_fdi) common[0] = 1'b0;
    if (common[2]) return MASK_F256;
    if (common[1]) return MASK_F68;
    if (common[0]) return MASK_RAW;
    return 3'b000;
  endfunction

endclass
