// dnb_die: the handles of one die: its configuration, the virtual interfaces of its AXI4
// subordinate and manager ports, its AXI4-Stream input and output, its APB port, its clocks and
// resets, the knobs of the channel direction it transmits (afe_tx: its own PLL, its lanes and
// sideband toward the partner) and of the direction it receives (afe_rx), and its APB driver
// (created by dnb_env). The testbench top creates one per die.
class dnb_die;

  int idx;
  string name;
  dnb_pkg::cfg_t cfg;
  s_axi_vif_t s_axi;  // DUT subordinate port: the testbench is the manager
  m_axi_vif_t m_axi;  // DUT manager port: the testbench is the subordinate
  axis_vif_t s_axis;  // DUT stream input: the testbench transmits
  axis_vif_t m_axis;  // DUT stream output: the testbench receives
  apb_vif_t apb_vif;
  clkrst_vif_t clk;
  afe_vif_t afe_tx;
  afe_vif_t afe_rx;
  dnb_apb_driver apb;

  function new(int die_idx, dnb_pkg::cfg_t die_cfg, s_axi_vif_t s_axi_port, m_axi_vif_t m_axi_port,
               axis_vif_t s_axis_port, axis_vif_t m_axis_port, apb_vif_t apb_port,
               clkrst_vif_t clk_port, afe_vif_t afe_tx_port, afe_vif_t afe_rx_port);
    this.idx = die_idx;
    this.name = (die_idx == DIE_A) ? "A" : "B";
    this.cfg = die_cfg;
    this.s_axi = s_axi_port;
    this.m_axi = m_axi_port;
    this.s_axis = s_axis_port;
    this.m_axis = m_axis_port;
    this.apb_vif = apb_port;
    this.clk = clk_port;
    this.afe_tx = afe_tx_port;
    this.afe_rx = afe_rx_port;
  endfunction

  // Link-clock cycles of this die since its clocks started.
  function longint cycles();
    return clk.lclk_cycles;
  endfunction

  task wait_lclk(int n);
    repeat (n) @(posedge clk.lclk);
  endtask

  // Wait until every reset of the die is released (after power-on).
  task wait_reset_done();
    wait (clk.released);
  endtask

endclass
