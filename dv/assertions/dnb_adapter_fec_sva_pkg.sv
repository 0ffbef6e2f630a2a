// dnb_adapter_fec_sva_pkg: counts of the FEC wire checker (dnb_adapter_fec_sva), shared by all
// adapters of a simulation and read by the top-level FEC tests: transmitted flits compared with
// the FEC reference model while FEC was in use, and the mismatches found.
package dnb_adapter_fec_sva_pkg;

  longint wire_checked = 0;
  longint wire_errors = 0;

endpackage
