// dnb_pkg: shared definitions of the Danube-D2D link controller.
// Holds the configuration record and its derived widths, the flit header layouts of the F256
// and F68 formats, the message unit formats of the protocol layer, the message classes and
// credit pools, the adapter link states and the sideband message record. Every unit and
// interface imports it. Bit layouts are the ones of the specification chapter "Flit and message
// formats"; a change here is a change of the link protocol and must be made there first.
package dnb_pkg;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------

  // Data rate of the mainband lanes. The link clock stays at 500 MHz; the rate sets how often the
  // front end presents a lane word (every cycle at 8 GT/s, every 2nd at 4, every 4th at 2).
  typedef enum logic [1:0] {
    RATE_GT2  = 2'd0,
    RATE_GT4  = 2'd1,
    RATE_GT8  = 2'd2,
    RATE_RSVD = 2'd3
  } rate_e;

  // Package style of the die-to-die channel (reported in the capabilities, informational).
  typedef enum logic [0:0] {
    PKG_STANDARD = 1'b0,
    PKG_ADVANCED = 1'b1
  } pkg_style_e;

  // Flit formats. The mask form is used for capabilities and the format-enable register.
  typedef enum logic [1:0] {
    FMT_RAW  = 2'd0,
    FMT_F68  = 2'd1,
    FMT_F256 = 2'd2,
    FMT_NONE = 2'd3
  } flit_fmt_e;

  localparam int FMT_MASK_W = 3;
  localparam logic [FMT_MASK_W-1:0] FMT_MASK_RAW = 3'b001;
  localparam logic [FMT_MASK_W-1:0] FMT_MASK_F68 = 3'b010;
  localparam logic [FMT_MASK_W-1:0] FMT_MASK_F256 = 3'b100;

  // One record of every build-time parameter. Each unit takes it as parameter CFG and derives its
  // widths with the functions below. Checked at elaboration by cfg_check() in every unit's top.
  typedef struct packed {
    pkg_style_e pkg_style;
    int num_modules;  // 1, 2 or 4 mainband modules
    int lanes;  // data lanes per module: 16 or 64
    int spares;  // spare lanes per module: 0..4
    int word_w;  // bits per lane per word strobe: 16
    rate_e max_rate;  // top of the rate ladder
    int fdi_bytes;  // flit datapath width: 64 or 256 bytes
    logic [FMT_MASK_W-1:0] formats;  // supported flit formats (FMT_MASK_*)
    int axi_data_w;  // AXI4 and AXI4-Stream data width: 256, 512 or 1024
    int axi_addr_w;  // AXI4 address width: 32..64
    int axi_id_w;  // AXI4 subordinate ID width: 1..8
    int axi_user_w;  // AXI4 user width on every channel: 1..16
    int axis_id_w;  // AXI4-Stream TID width: 1..8
    int axis_dest_w;  // AXI4-Stream TDEST width: 1..8
    int axis_user_w;  // AXI4-Stream TUSER width: 1..32
    int wr_tags;  // outstanding writes: power of 2, 2..256
    int rd_tags;  // outstanding reads: power of 2, 2..256
    int retry_flits;  // retry buffer depth in flits: power of 2, 4..128
    int deskew_depth;  // receive deskew FIFO depth in words: power of 2, 4..64
    int sb_word_w;  // sideband deserializer bits per sideband clock per module: 8
    int seq_explicit_max;  // F68: explicit sequence number at least every this many flits
    int pool_wreq_hdr;  // receive credit pools, in messages (headers) or beats (data), 1..255
    int pool_wreq_data;
    int pool_rreq_hdr;
    int pool_rsp_hdr;
    int pool_rsp_data;
    int pool_strm_data;
    int wdb_beats;  // write-data buffer depth in beats (transmit side)
    int rob_beats;  // read reorder buffer depth in beats (requester side)
    int xing_depth;  // bridge aclk/lclk crossing queue depth: power of 2, >= xing_min_depth()
  } cfg_t;

  // Baseband-DFE: two modules of 64 lanes plus 4 spares, 8 GT/s, 256-byte flit datapath, 1024-bit
  // AXI, 64-flit retry buffer, 64 outstanding per direction. 128 GB/s per direction.
  localparam cfg_t CFG_BASEBAND_DFE = '{
      pkg_style: PKG_ADVANCED,
      num_modules: 2,
      lanes: 64,
      spares: 4,
      word_w: 16,
      max_rate: RATE_GT8,
      fdi_bytes: 256,
      formats: FMT_MASK_RAW | FMT_MASK_F68 | FMT_MASK_F256,
      axi_data_w: 1024,
      axi_addr_w: 64,
      axi_id_w: 8,
      axi_user_w: 16,
      axis_id_w: 8,
      axis_dest_w: 8,
      axis_user_w: 32,
      wr_tags: 64,
      rd_tags: 64,
      retry_flits: 64,
      deskew_depth: 16,
      sb_word_w: 8,
      seq_explicit_max: 8,
      pool_wreq_hdr: 32,
      pool_wreq_data: 128,
      pool_rreq_hdr: 32,
      pool_rsp_hdr: 64,
      pool_rsp_data: 96,
      pool_strm_data: 96,
      wdb_beats: 128,
      rob_beats: 128,
      xing_depth: 8
  };

  // RF-control: one module of 16 lanes plus 2 spares, 4 GT/s at most, 64-byte flit datapath,
  // 256-bit AXI, 16-flit retry buffer, 8 outstanding, 8-entry deskew FIFOs.
  localparam cfg_t CFG_RF_CONTROL = '{
      pkg_style: PKG_STANDARD,
      num_modules: 1,
      lanes: 16,
      spares: 2,
      word_w: 16,
      max_rate: RATE_GT4,
      fdi_bytes: 64,
      formats: FMT_MASK_RAW | FMT_MASK_F68,
      axi_data_w: 256,
      axi_addr_w: 64,
      axi_id_w: 8,
      axi_user_w: 16,
      axis_id_w: 8,
      axis_dest_w: 8,
      axis_user_w: 32,
      wr_tags: 8,
      rd_tags: 8,
      retry_flits: 16,
      deskew_depth: 8,
      sb_word_w: 8,
      seq_explicit_max: 8,
      pool_wreq_hdr: 8,
      pool_wreq_data: 32,
      pool_rreq_hdr: 8,
      pool_rsp_hdr: 8,
      pool_rsp_data: 32,
      pool_strm_data: 32,
      wdb_beats: 64,
      rob_beats: 64,
      xing_depth: 4
  };

  // ---------------------------------------------------------------------------------------------
  // Units of the message stream and derived widths
  // ---------------------------------------------------------------------------------------------

  localparam int UNIT_W = 64;  // one message unit: 8 bytes
  localparam int UNIT_BYTES = 8;
  localparam int F256_BYTES = 256;
  localparam int F256_HDR_BYTES = 4;
  localparam int F256_CRC_BYTES = 4;
  localparam int F256_PAYLOAD_UNITS = 31;
  // F256 with FEC: unit 30 of the FDI beat is zero like unit 31 (bytes 244..255 carry the CRC and
  // the FEC parity).
  localparam int F256_FEC_PAYLOAD_UNITS = 30;
  localparam int F68_BYTES = 68;
  localparam int F68_HDR_BYTES = 2;
  localparam int F68_CRC_BYTES = 2;
  localparam int F68_PAYLOAD_UNITS = 8;
  localparam int MAX_HDRS_PER_FLIT = 4;  // message headers that may start in one flit
  localparam int MAX_CLASS_ENDS_PER_FLIT = 2;  // messages of one class that may end in one flit
  localparam int MAX_CREDIT_MSGS_PER_FLIT = 1;
  // Packer cycles that take a message in which a waiting credit return may be passed over, plus
  // one: the return is taken at the latest in the CRED_WAIT_MAX-th (chapter "Protocol layer").
  localparam int CRED_WAIT_MAX = 16;
  localparam int SEQ_W = 8;  // retry sequence number width
  localparam int TAG_FIELD_W = 8;  // tag field width in AW/AR/W/R/B messages
  localparam int MSG_USER_W = 16;  // user field width in AW/AR/W/R/B messages
  localparam int MSG_TUSER_W = 32;  // TUSER field width in stream messages
  localparam int CREDIT_W = 8;  // credit count width (pool sizes and returns)
  localparam int PM_IDLE_CYCLES = 64;  // transmit idle cycles before a power-management entry
  localparam int ESCALATION_LIMIT = 2;  // retrains without ack progress before link error

  // Lane bytes per RDI word at full width (all lanes of all modules, one word strobe).
  function automatic int rdi_bytes(cfg_t cfg);
    return cfg.num_modules * cfg.lanes * cfg.word_w / 8;
  endfunction

  function automatic int fdi_units(cfg_t cfg);
    return cfg.fdi_bytes / UNIT_BYTES;
  endfunction

  // Data units of one W, R or stream beat.
  function automatic int data_units(cfg_t cfg);
    return cfg.axi_data_w / UNIT_W;
  endfunction

  // Strobe (or keep) units of one beat: one strobe bit per data byte, 64 bits per unit.
  function automatic int strb_units(cfg_t cfg);
    return (cfg.axi_data_w / 8 + UNIT_W - 1) / UNIT_W;
  endfunction

  // Longest message in units: a stream beat with keep and strobe units.
  function automatic int max_msg_units(cfg_t cfg);
    return 1 + data_units(cfg) + 2 * strb_units(cfg);
  endfunction

  // Payload units of one flit of the given format on this datapath.
  function automatic int payload_units(cfg_t cfg, flit_fmt_e fmt);
    case (fmt)
      FMT_F256: return F256_PAYLOAD_UNITS;
      FMT_F68: return F68_PAYLOAD_UNITS;
      FMT_RAW, FMT_NONE: return fdi_units(cfg);
      default: return fdi_units(cfg);
    endcase
  endfunction

  // Crossing queues of the bridges (dnb_fifo_async, one per message kind and direction): the
  // pointer round trip in cycles between equal clocks (write 1, pointer synchronization 2 + 1,
  // read 1, and back), and the depth that keeps a queue at the configuration's top rate. A queue
  // of depth N moves at most N entries per round trip. Every request and stream transfer carries
  // at least one data beat (a W, R or stream message) in one direction of the link, so no
  // message kind's sustained rate exceeds the link's beat rate: the RDI bytes per cycle at
  // max_rate (a word every cycle at 8 GT/s, every 2nd at 4, every 4th at 2) over the bytes of
  // one beat, and at most one entry per cycle. Baseband-DFE: 256 bytes a cycle, beat 128 bytes:
  // 1 entry a cycle, depth 8. RF-control: 16 bytes a cycle, beat 32 bytes: 0.5 a cycle, depth 4.
  localparam int XING_ROUND_TRIP = 8;
  localparam int XING_MIN_DEPTH = 4;  // smallest depth of dnb_fifo_async

  function automatic int xing_min_depth(cfg_t cfg);
    int link_bytes;
    int beat_bytes;
    int need;
    case (cfg.max_rate)
      RATE_GT8: link_bytes = rdi_bytes(cfg);
      RATE_GT4: link_bytes = rdi_bytes(cfg) / 2;
      RATE_GT2, RATE_RSVD: link_bytes = rdi_bytes(cfg) / 4;
      default: link_bytes = rdi_bytes(cfg) / 4;
    endcase
    beat_bytes = cfg.axi_data_w / 8;
    if (link_bytes > beat_bytes) link_bytes = beat_bytes;
    need = (XING_ROUND_TRIP * link_bytes + beat_bytes - 1) / beat_bytes;
    return (need < XING_MIN_DEPTH) ? XING_MIN_DEPTH : need;
  endfunction

  // Data-width conversion of a mixed pair (chapter "Protocol layer"): the wider die converts, and
  // the link carries beats of the narrower die's width. narrow_code gives log2 of the local width
  // over the partner's when the partner's is narrower (0 when it is equal or wider); a partner
  // width that is not the local width divided by 1, 2 or 4, nor wider, is not convertible.
  localparam int NARROW_LOG2_W = 2;
  localparam int NARROW_MAX_LOG2 = 2;

  // Data units and strobe (keep) units of one W, R or stream beat on a link whose partner is
  // narrower by 2**narrow_log2: the beat carries the partner's width (compact form, chapter
  // "Protocol layer", section "Data-width conversion"). narrow_log2 = 0 gives data_units and
  // strb_units.
  function automatic int data_units_narrow(cfg_t cfg, int narrow_log2);
    return (cfg.axi_data_w / (1 << narrow_log2)) / UNIT_W;
  endfunction

  function automatic int strb_units_narrow(cfg_t cfg, int narrow_log2);
    return ((cfg.axi_data_w / (1 << narrow_log2)) / 8 + UNIT_W - 1) / UNIT_W;
  endfunction

  function automatic logic [NARROW_LOG2_W-1:0] narrow_code(int local_w, int partner_w);
    if (partner_w == local_w / 2) return NARROW_LOG2_W'(1);
    if (partner_w == local_w / 4) return NARROW_LOG2_W'(2);
    return '0;
  endfunction

  function automatic logic width_convertible(int local_w, int partner_w);
    return (partner_w == local_w) || (partner_w == local_w / 2) || (partner_w == local_w / 4) ||
        (partner_w == local_w * 2) || (partner_w == local_w * 4);
  endfunction

  function automatic int clog2_min1(int value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  // Legal-value check of a configuration record; returns 0 when every field is legal.
  function automatic int cfg_error(cfg_t cfg);
    int err;
    err = 0;
    if (!(cfg.num_modules inside {1, 2, 4})) err = 1;
    if (!(cfg.lanes inside {16, 64})) err = 2;
    if (cfg.spares < 0 || cfg.spares > 4) err = 3;
    if (cfg.word_w != 16) err = 4;
    if (cfg.max_rate == RATE_RSVD) err = 5;
    if (!(cfg.fdi_bytes inside {64, 256})) err = 6;
    if ((cfg.formats & FMT_MASK_F256) != 0 && cfg.fdi_bytes != 256) err = 7;
    if (cfg.formats == '0) err = 8;
    if (!(cfg.axi_data_w inside {256, 512, 1024})) err = 9;
    if (cfg.axi_addr_w < 32 || cfg.axi_addr_w > 64) err = 10;
    if (cfg.axi_id_w < 1 || cfg.axi_id_w > 8) err = 11;
    if (cfg.axi_user_w < 1 || cfg.axi_user_w > MSG_USER_W) err = 12;
    if (cfg.axis_id_w < 1 || cfg.axis_id_w > 8) err = 13;
    if (cfg.axis_dest_w < 1 || cfg.axis_dest_w > 8) err = 14;
    if (cfg.axis_user_w < 1 || cfg.axis_user_w > MSG_TUSER_W) err = 15;
    if (cfg.wr_tags < 2 || cfg.wr_tags > 256 || (cfg.wr_tags & (cfg.wr_tags - 1)) != 0) err = 16;
    if (cfg.rd_tags < 2 || cfg.rd_tags > 256 || (cfg.rd_tags & (cfg.rd_tags - 1)) != 0) err = 17;
    if (cfg.retry_flits < 4 || cfg.retry_flits > 128) err = 18;
    if ((cfg.retry_flits & (cfg.retry_flits - 1)) != 0) err = 18;
    if (cfg.deskew_depth < 4 || cfg.deskew_depth > 64) err = 19;
    if ((cfg.deskew_depth & (cfg.deskew_depth - 1)) != 0) err = 19;
    if (cfg.sb_word_w != 8) err = 20;
    if (cfg.seq_explicit_max < 1 || cfg.seq_explicit_max > 16) err = 21;
    if (cfg.pool_wreq_hdr < 1 || cfg.pool_wreq_hdr > 255) err = 22;
    if (cfg.pool_wreq_data < 1 || cfg.pool_wreq_data > 255) err = 22;
    if (cfg.pool_rreq_hdr < 1 || cfg.pool_rreq_hdr > 255) err = 22;
    if (cfg.pool_rsp_hdr < 1 || cfg.pool_rsp_hdr > 255) err = 22;
    if (cfg.pool_rsp_data < 1 || cfg.pool_rsp_data > 255) err = 22;
    if (cfg.pool_strm_data < 1 || cfg.pool_strm_data > 255) err = 22;
    if (cfg.wdb_beats < 2 || cfg.rob_beats < 2) err = 23;
    // The lane bytes of one RDI word must be a whole number of units.
    if ((rdi_bytes(cfg) % UNIT_BYTES) != 0) err = 24;
    // Crossing queues: a power of 2 that keeps the top rate (xing_min_depth), at most 64.
    if (cfg.xing_depth < xing_min_depth(cfg) || cfg.xing_depth > 64) err = 25;
    if ((cfg.xing_depth & (cfg.xing_depth - 1)) != 0) err = 25;
    // The lane bytes of one RDI word (all lanes of all modules, one strobe) must fit in one FDI
    // beat: the adapter sends a flit or Raw beat as one or more whole RDI words, and never packs
    // several beats into one word. Refuses four 64-lane modules (512 bytes) on any datapath and
    // more than 64 lane bytes (two 64-lane modules, one 64-lane or four 16-lane modules) on a
    // 64-byte datapath.
    if (rdi_bytes(cfg) > cfg.fdi_bytes) err = 26;
    return err;
  endfunction

  // The rule of cfg_error's result, for the elaboration message of a refused configuration.
  function automatic string cfg_error_text(int err);
    case (err)
      0: return "legal";
      1: return "num_modules must be 1, 2 or 4";
      2: return "lanes must be 16 or 64";
      3: return "spares must be 0 to 4";
      4: return "word_w must be 16";
      5: return "max_rate must be 2, 4 or 8 GT/s";
      6: return "fdi_bytes must be 64 or 256";
      7: return "F256 needs fdi_bytes = 256";
      8: return "formats must not be empty";
      9: return "axi_data_w must be 256, 512 or 1024";
      10: return "axi_addr_w must be 32 to 64";
      11: return "axi_id_w must be 1 to 8";
      12: return "axi_user_w must be 1 to 16";
      13: return "axis_id_w must be 1 to 8";
      14: return "axis_dest_w must be 1 to 8";
      15: return "axis_user_w must be 1 to 32";
      16: return "wr_tags must be a power of 2, 2 to 256";
      17: return "rd_tags must be a power of 2, 2 to 256";
      18: return "retry_flits must be a power of 2, 4 to 128";
      19: return "deskew_depth must be a power of 2, 4 to 64";
      20: return "sb_word_w must be 8";
      21: return "seq_explicit_max must be 1 to 16";
      22: return "every receive pool must be 1 to 255";
      23: return "wdb_beats and rob_beats must be at least 2";
      24: return "the RDI word must be a whole number of 8-byte units";
      25: return "xing_depth must be a power of 2, xing_min_depth to 64";
      26: return "the lane bytes of one RDI word (rdi_bytes) exceed the flit datapath (fdi_bytes)";
      default: return "unknown rule";
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Flit headers
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FLIT_PAYLOAD = 2'd0,
    FLIT_NOP = 2'd1,
    FLIT_PDS = 2'd2,
    FLIT_RSVD = 2'd3
  } flit_type_e;

  localparam logic [1:0] PROTO_ID_DANUBE = 2'd0;  // AXI4 and AXI4-Stream mapping of this block

  // F256: ack command. F68: command of the shared 8-bit field.
  typedef enum logic [1:0] {
    ACK_CMD_NONE = 2'd0,  // F256: no ack/nak in this flit. F68: field is the explicit sequence
    ACK_CMD_ACK  = 2'd1,
    ACK_CMD_NAK  = 2'd2,
    ACK_CMD_RSVD = 2'd3
  } ack_cmd_e;

  localparam logic [1:0] F68_CMD_SEQ = 2'd0;

  // F256 header: bytes 0..3 of the flit (bit 0 = bit 0 of byte 0).
  typedef struct packed {
    logic [7:0] rsvd_hi;  // [31:24] sent 0, ignored
    logic [SEQ_W-1:0] ack_seq;  // [23:16] acked or naked sequence number
    logic [SEQ_W-1:0] seq;  // [15:8]  sequence number of this flit
    ack_cmd_e ack_cmd;  // [7:6]
    logic rsvd5;  // [5]     sent 0, ignored
    logic stack_id;  // [4]
    logic [1:0] proto_id;  // [3:2]
    flit_type_e flit_type;  // [1:0]
  } f256_hdr_t;

  // F68 header: bytes 0..1 of the flit.
  typedef struct packed {
    logic [SEQ_W-1:0] field;  // [15:8] explicit sequence, or acked/naked sequence
    ack_cmd_e cmd;  // [7:6]  ACK_CMD_NONE here means F68_CMD_SEQ
    logic rsvd5;  // [5]
    logic stack_id;  // [4]
    logic [1:0] proto_id;  // [3:2]
    flit_type_e flit_type;  // [1:0]
  } f68_hdr_t;

  // CRC polynomials (normal form, without the leading term), MSB-first per byte, no final XOR.
  localparam int CRC32_W = 32;
  localparam logic [CRC32_W-1:0] CRC32_POLY = 32'h1EDC_6F41;
  localparam logic [CRC32_W-1:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam int CRC16_W = 16;
  localparam logic [CRC16_W-1:0] CRC16_POLY = 16'h1021;
  localparam logic [CRC16_W-1:0] CRC16_INIT = 16'hFFFF;

  // ---------------------------------------------------------------------------------------------
  // Messages
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [3:0] {
    MSG_PAD = 4'd0,
    MSG_AW = 4'd1,
    MSG_AR = 4'd2,
    MSG_W = 4'd3,
    MSG_R = 4'd4,
    MSG_B = 4'd5,
    MSG_STREAM = 4'd6,
    MSG_CREDIT = 4'd7
  } msg_type_e;

  // Packer input classes, in the order of the arbiter's request vector.
  typedef enum logic [1:0] {
    CLS_REQ  = 2'd0,
    CLS_RSP  = 2'd1,
    CLS_STRM = 2'd2,
    CLS_CRED = 2'd3
  } msg_class_e;

  localparam int NUM_CLASSES = 4;

  // Receive credit pools. Each message consumes one credit of exactly one pool.
  typedef enum logic [2:0] {
    POOL_WREQ_HDR  = 3'd0,
    POOL_WREQ_DATA = 3'd1,
    POOL_RREQ_HDR  = 3'd2,
    POOL_RSP_HDR   = 3'd3,
    POOL_RSP_DATA  = 3'd4,
    POOL_STRM_DATA = 3'd5
  } pool_e;

  localparam int NUM_POOLS = 6;

  // One count per pool; also the layout of bits [55:8] of a credit-return message.
  typedef struct packed {
    logic [CREDIT_W-1:0] strm_data;
    logic [CREDIT_W-1:0] rsp_data;
    logic [CREDIT_W-1:0] rsp_hdr;
    logic [CREDIT_W-1:0] rreq_hdr;
    logic [CREDIT_W-1:0] wreq_data;
    logic [CREDIT_W-1:0] wreq_hdr;
  } credits_t;

  // AW and AR: first unit. The second unit is the address.
  typedef struct packed {
    logic [2:0] rsvd_hi;  // [63:61]
    logic [MSG_USER_W-1:0] user;  // [60:45]
    logic [3:0] region;  // [44:41]
    logic [3:0] qos;  // [40:37]
    logic [2:0] prot;  // [36:34]
    logic [3:0] cache;  // [33:30]
    logic lock;  // [29]
    logic [1:0] burst;  // [28:27]
    logic [2:0] size;  // [26:24]
    logic [7:0] len;  // [23:16]
    logic [TAG_FIELD_W-1:0] tag;  // [15:8]
    logic [3:0] rsvd_lo;  // [7:4]
    msg_type_e msg_type;  // [3:0]
  } ax_hdr_t;

  typedef struct packed {
    logic [31:0] rsvd_hi;  // [63:32]
    logic [MSG_USER_W-1:0] user;  // [31:16]
    logic [TAG_FIELD_W-1:0] tag;  // [15:8]
    logic [1:0] rsvd_lo;  // [7:6]
    logic strb_present;  // [5] strobe units follow the data units
    logic last;  // [4]
    msg_type_e msg_type;  // [3:0]
  } w_hdr_t;

  typedef struct packed {
    logic [31:0] rsvd_hi;  // [63:32]
    logic [MSG_USER_W-1:0] user;  // [31:16]
    logic [TAG_FIELD_W-1:0] tag;  // [15:8]
    logic rsvd_lo;  // [7]
    logic [1:0] resp;  // [6:5]
    logic last;  // [4] R: RLAST; B: 0
    msg_type_e msg_type;  // [3:0]
  } rb_hdr_t;

  typedef struct packed {
    logic [7:0] rsvd_hi;  // [63:56]
    logic [MSG_TUSER_W-1:0] tuser;  // [55:24]
    logic [7:0] tdest;  // [23:16]
    logic [7:0] tid;  // [15:8]
    logic rsvd_lo;  // [7]
    logic strb_present;  // [6] TSTRB units follow (after the keep units, if any)
    logic keep_present;  // [5] TKEEP units follow the data units
    logic last;  // [4] TLAST
    msg_type_e msg_type;  // [3:0]
  } s_hdr_t;

  typedef struct packed {
    logic [7:0] rsvd_hi;   // [63:56]
    credits_t   credits;   // [55:8]
    logic [3:0] rsvd_lo;   // [7:4]
    msg_type_e  msg_type;  // [3:0]
  } cred_hdr_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // Length in units of the message whose header unit is hdr; 0 for PAD and reserved types (the
  // receiver treats the rest of the flit as pad, and counts a reserved type as a protocol error).
  function automatic int msg_units(cfg_t cfg, logic [UNIT_W-1:0] hdr);
    return msg_units_narrow(cfg, hdr, 0);
  endfunction

  // Length of a message on a link whose partner is narrower by 2**narrow_log2 (beats in the
  // partner's width).
  function automatic int msg_units_narrow(cfg_t cfg, logic [UNIT_W-1:0] hdr, int narrow_log2);
    int n;
    int d;
    int m;
    d = data_units_narrow(cfg, narrow_log2);
    m = strb_units_narrow(cfg, narrow_log2);
    case (msg_type_e'(hdr[3:0]))
      MSG_PAD: n = 0;
      MSG_AW, MSG_AR: n = 2;
      MSG_B, MSG_CREDIT: n = 1;
      MSG_R: n = 1 + d;
      MSG_W: n = 1 + d + (hdr[5] ? m : 0);
      MSG_STREAM: n = 1 + d + (hdr[5] ? m : 0) + (hdr[6] ? m : 0);
      default: n = 0;
    endcase
    return n;
  endfunction

  // Class of a message type (packer input and receive delivery).
  function automatic msg_class_e msg_class(msg_type_e t);
    case (t)
      MSG_AW, MSG_AR, MSG_W: return CLS_REQ;
      MSG_R, MSG_B: return CLS_RSP;
      MSG_STREAM: return CLS_STRM;
      MSG_PAD, MSG_CREDIT: return CLS_CRED;
      default: return CLS_CRED;
    endcase
  endfunction

  // Pool a message type consumes (not used for CREDIT).
  function automatic pool_e msg_pool(msg_type_e t);
    case (t)
      MSG_AW: return POOL_WREQ_HDR;
      MSG_W: return POOL_WREQ_DATA;
      MSG_AR: return POOL_RREQ_HDR;
      MSG_B: return POOL_RSP_HDR;
      MSG_R: return POOL_RSP_DATA;
      MSG_STREAM, MSG_PAD, MSG_CREDIT: return POOL_STRM_DATA;
      default: return POOL_STRM_DATA;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Adapter link state and the raw die-to-die interface state handshake
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [2:0] {
    LSM_RESET = 3'd0,  // link down; parameter exchange runs once the PHY is ACTIVE
    LSM_ACTIVE = 3'd1,
    LSM_L1 = 3'd2,
    LSM_L2 = 3'd3,
    LSM_RETRAIN = 3'd4,
    LSM_LINKERROR = 3'd5
  } lsm_state_e;

  // Request of the adapter to the logical PHY on the RDI.
  typedef enum logic [2:0] {
    RDI_REQ_NOP = 3'd0,  // no change
    RDI_REQ_ACTIVE = 3'd1,  // train (from RESET) or return to ACTIVE
    RDI_REQ_RETRAIN = 3'd2,
    RDI_REQ_L1 = 3'd3,
    RDI_REQ_L2 = 3'd4,
    RDI_REQ_LINKERROR = 3'd5
  } rdi_req_e;

  // State of the logical PHY as the adapter sees it on the RDI.
  typedef enum logic [2:0] {
    RDI_STS_RESET = 3'd0,  // not trained (RESET, SBINIT, MBINIT, MBTRAIN, LINKINIT)
    RDI_STS_ACTIVE = 3'd1,
    RDI_STS_RETRAIN = 3'd2,
    RDI_STS_L1 = 3'd3,
    RDI_STS_L2 = 3'd4,
    RDI_STS_LINKERROR = 3'd5  // TRAINERROR or link error
  } rdi_sts_e;

  // Active width of each module, as the logical PHY runs it.
  typedef enum logic [1:0] {
    WIDTH_FULL = 2'd0,
    WIDTH_HALF = 2'd1,
    WIDTH_QUARTER = 2'd2,
    WIDTH_RSVD = 2'd3
  } width_e;

  // ---------------------------------------------------------------------------------------------
  // Sideband message record (the header layout and message codes are in dnb_phy_pkg)
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SB_CLS_TRAIN = 2'd0,
    SB_CLS_LINKMGMT = 2'd1,
    SB_CLS_REGREQ = 2'd2,
    SB_CLS_REGCPL = 2'd3
  } sb_class_e;

  localparam int NUM_SB_CLASSES = 4;

  typedef struct packed {
    logic [63:0] hdr;
    logic [63:0] data;
    logic has_data;
  } sb_msg_t;

  // ---------------------------------------------------------------------------------------------
  // Register access bus (APB bridge and remote access to the register file)
  // ---------------------------------------------------------------------------------------------

  localparam int REG_ADDR_W = 16;
  localparam int REG_DATA_W = 32;

endpackage
