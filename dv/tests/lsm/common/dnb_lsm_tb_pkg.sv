// dnb_lsm_tb_pkg: classes of the adapter link state manager unit tests: the parameter-exchange
// model (dnb_lsm_px_ref), the error-report model (dnb_lsm_err_ref) and the environment that
// drives one LSM through dnb_lsm_tb_if (dnb_lsm_env).
package dnb_lsm_tb_pkg;

  import dnb_pkg::*;
  import dnb_reg_pkg::*;
  import dnb_phy_pkg::*;

  `include "dnb_lsm_px_ref.svh"
  `include "dnb_lsm_err_ref.svh"
  `include "dnb_lsm_env.svh"

endpackage
