// dnb_sw_host: runs the shipped C driver (sw/dnb_drv.c) against one die's register port through
// DPI-C (dv/sw/dnb_sw_dpi.c). call() starts one driver function; every register access the
// driver makes is performed here on APB with the die's dnb_apb_driver (so it takes the time a
// real access takes) and its result handed back, until the driver function returns; result(i)
// then gives its result words (0: the driver's return code, DNB_OK = 0). The operations and
// their result words are those of dnb_sw_dpi.c.
import "DPI-C" function int dnb_sw_start(
  input int die,
  input int op,
  input int a0,
  input int a1
);
import "DPI-C" function int dnb_sw_access(
  input  int die,
  output int write,
  output int offset,
  output int wdata
);
import "DPI-C" function int dnb_sw_resume(
  input int die,
  input int rdata
);
import "DPI-C" function int dnb_sw_result(
  input int die,
  input int idx
);

class dnb_sw_host;

  // Driver functions (dnb_sw_dpi.c)
  localparam int SW_PROBE = 0;  // dnb_probe: 1 modules, 2 lanes, 3 spares, 4 max_rate, 5 formats,
                                // 6 fdi_bytes, 7 axi_data_w, 8 wr_tags, 9 rd_tags, 10 retry
  localparam int SW_BRING_UP = 1;  // dnb_link_bring_up (a0 IRQ_ENABLE, a1 lane error limit)
  localparam int SW_STATUS = 2;  // dnb_read_status: 1 link_up, 2 width_mismatch, 3 sb_up,
                                 // 4 ltsm, 5 lsm, 6 rate, 7 format, 8 width, 9 modules, 10 lanes,
                                 // 11 lane_repair, 12 partner_cap_phy
  localparam int SW_COUNTERS = 3;  // dnb_read_counters: 1 + i counter i
  localparam int SW_CLEAR_COUNTERS = 4;
  localparam int SW_REMOTE_READ = 5;  // dnb_remote_read(a0): 1 data
  localparam int SW_REMOTE_WRITE = 6;  // dnb_remote_write(a0, a1)
  localparam int SW_IRQ_SERVICE = 7;  // dnb_irq_service: 1 and 2 causes, 3.. first error
  localparam int SW_FIRST_ERROR = 8;  // dnb_read_first_error: 1 valid, 2 more, 3 code,
                                      // 4 source, 5 context, 6 state
  localparam int SW_LANE_ERRORS = 9;  // dnb_read_lane_errors(a0 module, a1 lane): 1 count
  localparam int SW_MARGIN_SWEEP = 10;  // dnb_margin_sweep (a0 module | phase << 8 | vref << 12,
                                        // a1 lanes 0-31): 1 status, 2.. four summaries per lane
  localparam int SW_MARGIN_TX_PRBS = 11;  // dnb_margin_tx_prbs(a0)
  localparam int SW_HEALTH = 12;  // dnb_health_config (a0 en | auto << 1 | min << 8, a1
                                  // threshold), then dnb_health_read: 1 degraded, 2 module, 3 lane
  localparam int SW_HEALTH_CLEAR = 13;  // dnb_health_clear
  // Driver return codes (sw/dnb_drv.h)
  localparam int DNB_OK = 0;
  localparam int DNB_ETIMEDOUT = -2;
  localparam int DNB_EREMOTE = -5;

  dnb_die d;
  int calls = 0;
  int accesses = 0;

  function new(dnb_die d);
    this.d = d;
  endfunction

  task call(int op, int a0 = 0, int a1 = 0);
    int waiting;
    int write;
    int offset;
    int wdata;
    reg_data_t rdata;
    calls++;
    waiting = dnb_sw_start(d.idx, op, a0, a1);
    if (waiting < 0) dnb_tb_log::fail($sformatf("die %s: driver call %0d refused", d.name, op));
    while (waiting == 1) begin
      void'(dnb_sw_access(d.idx, write, offset, wdata));
      accesses++;
      if (write != 0) begin
        d.apb.write(reg_addr_t'(offset), reg_data_t'(wdata));
        rdata = '0;
      end else begin
        d.apb.read(reg_addr_t'(offset), rdata);
      end
      waiting = dnb_sw_resume(d.idx, int'(rdata));
    end
  endtask

  function int result(int idx);
    return dnb_sw_result(d.idx, idx);
  endfunction

endclass
