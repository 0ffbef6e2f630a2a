// dnb_tb_cfgs_pkg: test configurations of the parameter range (chapter "Parameters and
// configurations", "Test configurations"). They are not shipped: they exist so that module
// counts, lane widths and spare counts that no shipped configuration uses are linted, elaborated
// and run at the top level. One is selected at compile time by a define, for the two-die
// testbench (dnb_tb_pkg) and for the design-only wrapper dnb_tb_cfg_dut (lint and elaboration):
//   DNB_TB_M4X16    four 16-lane modules, 2 spares each, standard package, 8 GT/s, 256-byte flits
//   DNB_TB_M1X64    one 64-lane module, 4 spares, advanced package, 8 GT/s, 256-byte flits
//   DNB_TB_M2X16    two 16-lane modules without spare lanes, 8 GT/s, 64-byte flit datapath
//   DNB_TB_M4X64    four 64-lane modules on a 256-byte flit datapath: refused at elaboration (a
//                   512-byte RDI word is wider than the flit datapath), the negative lint target
package dnb_tb_cfgs_pkg;

  import dnb_pkg::*;

  // Four modules of 16 lanes plus 2 spares at 8 GT/s: 4 x 16 lanes x 16 bits = 128 bytes per
  // strobe, the RDI word. A 256-byte FDI beat (one F256 flit) is two RDI words (the adapter's
  // gearbox); 64 GB/s per direction, one 1024-bit beat per cycle.
  function automatic cfg_t cfg_m4x16();
    cfg_t cfg;
    cfg = '{
        pkg_style: PKG_STANDARD,
        num_modules: 4,
        lanes: 16,
        spares: 2,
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
    return cfg;
  endfunction

  // One module of 64 lanes plus 4 spares at 8 GT/s, advanced package: 128-byte RDI words, two
  // per F256 flit; 512-bit AXI (64-byte beats, two per cycle of lane bandwidth).
  function automatic cfg_t cfg_m1x64();
    cfg_t cfg;
    cfg = '{
        pkg_style: PKG_ADVANCED,
        num_modules: 1,
        lanes: 64,
        spares: 4,
        word_w: 16,
        max_rate: RATE_GT8,
        fdi_bytes: 256,
        formats: FMT_MASK_RAW | FMT_MASK_F68 | FMT_MASK_F256,
        axi_data_w: 512,
        axi_addr_w: 64,
        axi_id_w: 8,
        axi_user_w: 16,
        axis_id_w: 8,
        axis_dest_w: 8,
        axis_user_w: 32,
        wr_tags: 32,
        rd_tags: 32,
        retry_flits: 32,
        deskew_depth: 16,
        sb_word_w: 8,
        seq_explicit_max: 8,
        pool_wreq_hdr: 16,
        pool_wreq_data: 64,
        pool_rreq_hdr: 16,
        pool_rsp_hdr: 32,
        pool_rsp_data: 64,
        pool_strm_data: 64,
        wdb_beats: 64,
        rob_beats: 64,
        xing_depth: 8
    };
    return cfg;
  endfunction

  // Two modules of 16 lanes without spares at 8 GT/s: 64-byte RDI words on a 64-byte flit
  // datapath (Raw, F68), 256-bit AXI. A failed lane cannot be repaired: training degrades to half
  // width (chapter "Link training state machine", repair verdicts).
  function automatic cfg_t cfg_m2x16();
    cfg_t cfg;
    cfg = '{
        pkg_style: PKG_STANDARD,
        num_modules: 2,
        lanes: 16,
        spares: 0,
        word_w: 16,
        max_rate: RATE_GT8,
        fdi_bytes: 64,
        formats: FMT_MASK_RAW | FMT_MASK_F68,
        axi_data_w: 256,
        axi_addr_w: 64,
        axi_id_w: 8,
        axi_user_w: 16,
        axis_id_w: 8,
        axis_dest_w: 8,
        axis_user_w: 32,
        wr_tags: 16,
        rd_tags: 16,
        retry_flits: 16,
        deskew_depth: 16,
        sb_word_w: 8,
        seq_explicit_max: 8,
        pool_wreq_hdr: 8,
        pool_wreq_data: 32,
        pool_rreq_hdr: 8,
        pool_rsp_hdr: 16,
        pool_rsp_data: 32,
        pool_strm_data: 32,
        wdb_beats: 64,
        rob_beats: 64,
        xing_depth: 8
    };
    return cfg;
  endfunction

  // Four modules of 64 lanes on a 256-byte flit datapath: 512 lane bytes per RDI word, more than
  // one FDI beat carries. cfg_error refuses it (the lint target refused_m4x64 checks that
  // elaboration stops with the message of dnb_pkg::cfg_error_text).
  function automatic cfg_t cfg_m4x64();
    cfg_t cfg;
    cfg = '{
        pkg_style: PKG_ADVANCED,
        num_modules: 4,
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
    return cfg;
  endfunction

  // The configuration the defines select (four 16-lane modules without a define).
`ifdef DNB_TB_M1X64
  localparam cfg_t SEL_CFG = cfg_m1x64();
`elsif DNB_TB_M2X16
  localparam cfg_t SEL_CFG = cfg_m2x16();
`elsif DNB_TB_M4X64
  localparam cfg_t SEL_CFG = cfg_m4x64();
`else
  localparam cfg_t SEL_CFG = cfg_m4x16();
`endif

endpackage
