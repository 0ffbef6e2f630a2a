// dnb_scoreboard_pkg: the end-to-end scoreboard of the two-die testbench (dnb_scoreboard), fed by
// the reference model (dnb_ref_model_pkg) and by the agents' listeners (dnb_sb_write_listener on
// the memory agents, dnb_sb_done_listener on the manager agents, dnb_sb_stream_listener on the
// stream sinks); its read and stream checks are dnb_sb_reads and dnb_sb_stream.
package dnb_scoreboard_pkg;

  import dnb_tb_pkg::*;
  import dnb_axi_agent_pkg::*;
  import dnb_ref_model_pkg::*;

  `include "dv/scoreboard/dnb_sb_reads.svh"
  `include "dv/scoreboard/dnb_sb_stream.svh"
  `include "dv/scoreboard/dnb_scoreboard.svh"
  `include "dv/scoreboard/dnb_sb_write_listener.svh"
  `include "dv/scoreboard/dnb_sb_done_listener.svh"
  `include "dv/scoreboard/dnb_sb_stream_listener.svh"

endpackage
