// dnb_env_pkg: environment layer of the two-die testbench: dnb_env (the components of both dies)
// and dnb_test_base (bring-up, body, report). It imports the base layer (dnb_tb_pkg) and the
// packages of the traffic components (AXI4 and AXI4-Stream agents, reference model, scoreboard),
// which build on dnb_tb_pkg::dnb_component; see dv/README.rst, "Adding components".
package dnb_env_pkg;

  import dnb_tb_pkg::*;

  // >>> Traffic component packages: one import line per package, e.g.
  //     import dnb_axi_agent_pkg::*;
  import dnb_axi_agent_pkg::*;
  // <<< end of traffic component packages
  import dnb_ref_model_pkg::*;
  import dnb_scoreboard_pkg::*;
  import dnb_cov_pkg::*;

  `include "dnb_env.svh"
  `include "dnb_test_base.svh"
  `include "dnb_bringup_test_base.svh"
  `include "dnb_traffic_test_base.svh"

endpackage
