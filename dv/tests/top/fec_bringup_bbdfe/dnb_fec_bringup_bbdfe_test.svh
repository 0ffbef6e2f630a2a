// fec_bringup_bbdfe: F256 with FEC agreed in the parameter exchange on a Baseband-DFE pair
// (chapter "Die-to-die adapter", PX5; register map, FEC region). Both dies set FEC_CTRL.FEC_REQ
// before LINK_EN: FEC_STATUS must show FEC_ACTIVE and FEC_CAPABLE on both, LINK_PARAMS format
// F256, and random writes both ways (as wr_random_both, NUM_WRITES per direction) must complete
// with every byte checked by the scoreboard while the FEC wire checker (dnb_adapter_fec_sva:
// CRC-32C over bytes 0..243 in bytes 244..247, FEC parity in bytes 248..255 from the reference
// model) checks every transmitted flit; at least one flit per data write must have been checked
// and none may mismatch. Then die B clears FEC_REQ and the link is taken down and trained again
// (LINK_CMD.LINK_ERROR): FEC_ACTIVE must be 0 on both dies, the same traffic runs again with no
// flit transmitted with FEC. No CRC error may be counted on either die in either phase.
class dnb_fec_bringup_bbdfe_test extends dnb_wr_random_both_test;

  localparam reg_addr_t REG_FEC_CTRL = 16'h0800;
  localparam reg_addr_t REG_FEC_STATUS = 16'h0804;
  localparam int FEC_STATUS_ACTIVE = 0;
  localparam int FEC_STATUS_CAPABLE = 1;
  localparam int CNT_CRC_ERR_INDEX = 2;

  bit fec_req[NUM_DIES] = '{default: 1'b1};

  function new();
    super.new();
  endfunction

  virtual function string name();
    return "fec_bringup_bbdfe";
  endfunction

  virtual task program_die(dnb_die d);
    super.program_die(d);
    d.apb.write(REG_FEC_CTRL, 32'(fec_req[d.idx]));
  endtask

  // FEC_STATUS and LINK_PARAMS of both dies against the expected FEC state.
  task check_fec_status(bit exp_active);
    reg_data_t v;
    foreach (die[d]) begin
      die[d].apb.read(REG_FEC_STATUS, v);
      if (v[FEC_STATUS_ACTIVE] != exp_active || v[FEC_STATUS_CAPABLE] != 1'b1) begin
        fail($sformatf(
             "die %s: FEC_STATUS 0x%08h, expected FEC_ACTIVE %0d and FEC_CAPABLE 1",
             die[d].name,
             v,
             exp_active
             ));
      end
      die[d].apb.read(REG_LINK_PARAMS, v);
      if (int'(v[LINK_PARAMS_FORMAT_LSB+:2]) != FORMAT_F256) begin
        fail($sformatf("die %s: LINK_PARAMS 0x%08h, format not F256", die[d].name, v));
      end
      info($sformatf("die %s: FEC_ACTIVE %0d as expected", die[d].name, exp_active), 0);
    end
  endtask

  task check_no_crc_errors();
    reg_data_t v;
    foreach (die[d]) begin
      read_counter(die[d], CNT_CRC_ERR_INDEX, v);
      if (v != 0) fail($sformatf("die %s: CNT_CRC_ERR %0d, expected 0", die[d].name, v));
    end
  endtask

  virtual task body();
    longint checked0;
    longint checked1;
    check_fec_status(1'b1);
    checked0 = dnb_adapter_fec_sva_pkg::wire_checked;
    super.body();
    checked1 = dnb_adapter_fec_sva_pkg::wire_checked;
    info($sformatf("%0d flits with FEC checked on the wire", checked1 - checked0), 0);
    if (checked1 - checked0 < longint'(num_writes)) begin
      fail($sformatf(
           "only %0d flits with FEC checked for %0d writes per direction",
           checked1 - checked0,
           num_writes
           ));
    end
    if (dnb_adapter_fec_sva_pkg::wire_errors != 0) begin
      fail($sformatf(
           "%0d flits with a wrong CRC or FEC parity", dnb_adapter_fec_sva_pkg::wire_errors));
    end
    check_no_crc_errors();
    // One die no longer asks: the next parameter exchange turns FEC off on both.
    fec_req[DIE_B] = 1'b0;
    die[DIE_B].apb.write(REG_FEC_CTRL, 32'd0);
    drop_link(die[DIE_A]);
    check_fec_status(1'b0);
    checked0 = dnb_adapter_fec_sva_pkg::wire_checked;
    super.body();
    if (dnb_adapter_fec_sva_pkg::wire_checked != checked0) begin
      fail("flits with FEC transmitted after FEC was turned off");
    end
    check_no_crc_errors();
  endtask

endclass
