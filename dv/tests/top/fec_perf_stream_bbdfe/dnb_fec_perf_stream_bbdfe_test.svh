// fec_perf_stream_bbdfe: the test perf_stream with F256 with FEC on both dies (FEC_CTRL.FEC_REQ
// before LINK_EN; FEC_STATUS.FEC_ACTIVE checked on both after link up). The idle-link stream
// latencies FDI to FDI and AXI to AXI are printed beside 14 and 32 cycles (the FEC encoder and
// decoder add 2 + 5 cycles, chapter "Latency and throughput budget": the 14 is not held with FEC
// on); the payload share with 4 KB writes and the stream saturated is held to 85 % of the raw
// lane bandwidth. +ENFORCE in test.cfg names the targets that fail the test when missed. The FEC
// wire checker checks every transmitted flit; the scoreboard every write and stream beat.
class dnb_fec_perf_stream_bbdfe_test extends dnb_perf_stream_test;

  localparam reg_addr_t REG_FEC_CTRL = 16'h0800;
  localparam reg_addr_t REG_FEC_STATUS = 16'h0804;

  virtual function string name();
    return "fec_perf_stream_bbdfe";
  endfunction

  virtual task program_die(dnb_die d);
    super.program_die(d);
    d.apb.write(REG_FEC_CTRL, 32'd1);
  endtask

  virtual task body();
    reg_data_t v;
    foreach (die[d]) begin
      die[d].apb.read(REG_FEC_STATUS, v);
      if (!v[0]) fail($sformatf("die %s: FEC not in use (FEC_STATUS 0x%08h)", die[d].name, v));
    end
    super.body();
    if (dnb_adapter_fec_sva_pkg::wire_checked == 0) fail("no flit with FEC checked on the wire");
    if (dnb_adapter_fec_sva_pkg::wire_errors != 0) begin
      fail($sformatf(
           "%0d flits with a wrong CRC or FEC parity", dnb_adapter_fec_sva_pkg::wire_errors));
    end
  endtask

endclass
