// dnb_retry_f256: F256 flit fields as in the chapter "Flit and message formats", section "F256
// header": [1:0] flit type, [3:2] protocol ID, [4] stack ID, [5] reserved, [7:6] ack command,
// [15:8] sequence number, [23:16] ack sequence number, [31:24] reserved; payload bytes 4..251
// (31 units, FDI units 0..30); CRC in bytes 252..255. Static helpers only.
class dnb_retry_f256;

  localparam int FLIT_W = 2048;
  localparam int PAYLOAD_W = 31 * 64;
  localparam int PAYLOAD_LSB = 32;
  localparam logic [1:0] TYPE_PAYLOAD = 2'd0;
  localparam logic [1:0] TYPE_NOP = 2'd1;
  localparam logic [1:0] TYPE_PDS = 2'd2;
  localparam logic [1:0] TYPE_RSVD = 2'd3;
  localparam logic [1:0] CMD_NONE = 2'd0;
  localparam logic [1:0] CMD_ACK = 2'd1;
  localparam logic [1:0] CMD_NAK = 2'd2;
  localparam logic [1:0] CMD_RSVD = 2'd3;

  static function logic [FLIT_W-1:0] make(logic [1:0] flit_type, logic [1:0] proto_id,
                                          logic stack_id, logic [1:0] ack_cmd, logic [7:0] seq_num,
                                          logic [7:0] ack_num, logic [PAYLOAD_W-1:0] payload_bits);
    logic [FLIT_W-1:0] f;
    f = '0;
    f[1:0] = flit_type;
    f[3:2] = proto_id;
    f[4] = stack_id;
    f[7:6] = ack_cmd;
    f[15:8] = seq_num;
    f[23:16] = ack_num;
    f[PAYLOAD_LSB+:PAYLOAD_W] = payload_bits;
    return dnb_retry_crc::seal(f);
  endfunction

  static function logic [1:0] ftype(logic [FLIT_W-1:0] f);
    return f[1:0];
  endfunction

  static function logic [1:0] proto(logic [FLIT_W-1:0] f);
    return f[3:2];
  endfunction

  static function logic stack(logic [FLIT_W-1:0] f);
    return f[4];
  endfunction

  static function logic rsvd5(logic [FLIT_W-1:0] f);
    return f[5];
  endfunction

  static function logic [1:0] cmd(logic [FLIT_W-1:0] f);
    return f[7:6];
  endfunction

  static function logic [7:0] seq(logic [FLIT_W-1:0] f);
    return f[15:8];
  endfunction

  static function logic [7:0] ack_seq(logic [FLIT_W-1:0] f);
    return f[23:16];
  endfunction

  static function logic [7:0] rsvd_hi(logic [FLIT_W-1:0] f);
    return f[31:24];
  endfunction

  static function logic [PAYLOAD_W-1:0] payload(logic [FLIT_W-1:0] f);
    return f[PAYLOAD_LSB+:PAYLOAD_W];
  endfunction

  static function logic [PAYLOAD_W-1:0] random_payload();
    logic [PAYLOAD_W-1:0] p;
    for (int w = 0; w < PAYLOAD_W / 32; w++) p[32*w+:32] = $urandom;
    return p;
  endfunction

endclass
