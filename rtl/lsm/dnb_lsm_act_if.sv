// dnb_lsm_act_if: the actions one unit of the adapter link state manager proposes for the
// current cycle (dnb_lsm_pkg::lsm_act_t): all zero outside the phases the unit owns, so that the
// phase unit combines the proposals of all units with an OR (lclk, combinational).
// Modports: unit (drives the proposal), phase (reads it).
interface dnb_lsm_act_if;
  dnb_lsm_pkg::lsm_act_t act;

  modport unit(output act);
  modport phase(input act);
endinterface
