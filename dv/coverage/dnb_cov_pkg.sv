// dnb_cov_pkg: coverage and measurement support of the two-die testbench: the functional coverage
// collector sampled from the testbench interfaces (dnb_cov_collector, a component of dnb_env) and
// the record of the FDI probes (dnb_fdi_probe_db, written by dnb_fdi_probe, which dnb_cov_bind
// binds into every DUT). The credit-level coverage is the bound module dnb_cov_credit.
package dnb_cov_pkg;

  import dnb_tb_pkg::*;

  `include "dv/coverage/dnb_fdi_probe_db.svh"
  `include "dv/coverage/dnb_cov_collector.svh"

endpackage
