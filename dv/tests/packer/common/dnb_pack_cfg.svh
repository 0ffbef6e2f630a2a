// dnb_pack_cfg: configuration of one packer and unpacker test run, derived from the
// specification chapter "Flit and message formats": data units D = axi_data_w / 64, strobe units
// S = ceil(axi_data_w / 512), payload units of the format (31 F256, 30 F256 with FEC, 8 F68, the
// FDI beat in Raw; flit_fmt 3 selects F256 with FEC)
// and the FDI beat in units. It also holds the programmed partial-flit timeout and the weights of
// the four classes, and the FDI latency from the packer's transfer to the unpacker's pl_valid.
class dnb_pack_cfg;

  localparam int CLS_REQ = 0;
  localparam int CLS_RSP = 1;
  localparam int CLS_STRM = 2;
  localparam int CLS_CRED = 3;
  // Wait bound of a credit return (chapter "Protocol layer", rule P2): taken at the latest in the
  // 16th cycle, counted from its offer, in which the packer takes a message.
  localparam int CRED_WAIT_MAX = 16;

  int data_units;
  int strb_units;
  int strb_bits;
  int fdi_units;
  int payload_units;
  int max_units;
  string fmt_name;
  int partial_timeout;
  int weight[4];
  int pl_latency;

  function new(int data_w, int fdi_bytes, int flit_fmt);
    data_units = data_w / 64;
    strb_bits  = data_w / 8;
    strb_units = (strb_bits + 63) / 64;
    fdi_units  = fdi_bytes / 8;
    max_units  = 1 + data_units + 2 * strb_units;
    case (flit_fmt)
      3: begin
        payload_units = 30;
        fmt_name      = "F256 with FEC";
      end
      2: begin
        payload_units = 31;
        fmt_name      = "F256";
      end
      1: begin
        payload_units = 8;
        fmt_name      = "F68";
      end
      default: begin
        payload_units = fdi_units;
        fmt_name      = "Raw";
      end
    endcase
    partial_timeout = 0;
    weight          = '{1, 1, 1, 1};
    pl_latency      = 1;
  endfunction

  // Message length in units from the header unit (table "Header unit, bits [3:0], message type");
  // 0 for PAD and the reserved types.
  function int msg_len(logic [63:0] hdr);
    case (hdr[3:0])
      4'd1, 4'd2: return 2;
      4'd3: return 1 + data_units + (hdr[5] ? strb_units : 0);
      4'd4: return 1 + data_units;
      4'd5, 4'd7: return 1;
      4'd6: return 1 + data_units + (hdr[5] ? strb_units : 0) + (hdr[6] ? strb_units : 0);
      default: return 0;
    endcase
  endfunction

  // Class of a message type: request (AW, AR, W), response (R, B), stream, credit return.
  function int msg_class(logic [3:0] mtype);
    case (mtype)
      4'd1, 4'd2, 4'd3: return CLS_REQ;
      4'd4, 4'd5: return CLS_RSP;
      4'd6: return CLS_STRM;
      default: return CLS_CRED;
    endcase
  endfunction

  static function string class_name(int cls);
    case (cls)
      CLS_REQ:  return "REQ";
      CLS_RSP:  return "RSP";
      CLS_STRM: return "STRM";
      default:  return "CRED";
    endcase
  endfunction

  // Uniform random integer in lo..hi.
  static function int urand(int lo, int hi);
    return int'($urandom_range(unsigned'(hi), unsigned'(lo)));
  endfunction

  // A programmed weight of 0 acts as 1 (chapter "Protocol layer", section "Arbitration").
  function int eff_weight(int cls);
    return (weight[cls] == 0) ? 1 : weight[cls];
  endfunction

endclass
