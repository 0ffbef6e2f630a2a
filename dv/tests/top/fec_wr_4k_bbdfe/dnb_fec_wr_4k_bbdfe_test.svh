// fec_wr_4k_bbdfe: the test wr_4k_throughput with F256 with FEC on both dies (FEC_CTRL.FEC_REQ
// before LINK_EN; FEC_STATUS.FEC_ACTIVE checked on both after link up): 4 KB writes both ways at
// full rate, W beats per aclk cycle at each die's s_axi against the same target 0.9 (the FEC
// flit carries 30 payload units instead of 31, chapter "Latency and throughput budget"). The
// figure is printed as in wr_4k_throughput; a miss fails the test. The FEC wire checker checks
// every transmitted flit; the scoreboard every write.
class dnb_fec_wr_4k_bbdfe_test extends dnb_wr_4k_throughput_test;

  localparam reg_addr_t REG_FEC_CTRL = 16'h0800;
  localparam reg_addr_t REG_FEC_STATUS = 16'h0804;

  virtual function string name();
    return "fec_wr_4k_bbdfe";
  endfunction

  virtual task program_die(dnb_die d);
    super.program_die(d);
    d.apb.write(REG_FEC_CTRL, 32'd1);
  endtask

  virtual task body();
    reg_data_t v;
    longint checked0;
    foreach (die[d]) begin
      die[d].apb.read(REG_FEC_STATUS, v);
      if (!v[0]) fail($sformatf("die %s: FEC not in use (FEC_STATUS 0x%08h)", die[d].name, v));
    end
    checked0 = dnb_adapter_fec_sva_pkg::wire_checked;
    super.body();
    info($sformatf(
         "%0d flits with FEC checked on the wire", dnb_adapter_fec_sva_pkg::wire_checked - checked0
         ), 0);
    if (dnb_adapter_fec_sva_pkg::wire_checked - checked0 <
        longint'(num_writes) * 2 * BEATS / 2) begin
      fail("fewer flits with FEC checked on the wire than the writes need");
    end
    if (dnb_adapter_fec_sva_pkg::wire_errors != 0) begin
      fail($sformatf(
           "%0d flits with a wrong CRC or FEC parity", dnb_adapter_fec_sva_pkg::wire_errors));
    end
  endtask

endclass
