// dnb_ref_model_pkg: the transaction-level reference model of the link (dnb_ref_model), written
// from the specification chapter "Protocol layer", and the records of its predictions: the
// expected write and read at the partner's manager port (dnb_ref_exp_write, dnb_ref_exp_read), the
// expected response at the requester's subordinate port (dnb_ref_exp_resp) and the expected stream
// transfer at the partner's m_axis (dnb_ref_exp_stream). Predictions go to a dnb_ref_sink (the
// scoreboard). The model is fed by the AXI4 manager agents' request listeners
// (dnb_ref_accept_listener) and the stream sources' listeners (dnb_ref_stream_listener).
package dnb_ref_model_pkg;

  import dnb_tb_pkg::*;
  import dnb_axi_agent_pkg::*;

  `include "dv/model/dnb_ref_exp_write.svh"
  `include "dv/model/dnb_ref_exp_read.svh"
  `include "dv/model/dnb_ref_exp_stream.svh"
  `include "dv/model/dnb_ref_exp_resp.svh"
  `include "dv/model/dnb_ref_wconv.svh"
  `include "dv/model/dnb_ref_sink.svh"
  `include "dv/model/dnb_ref_model.svh"
  `include "dv/model/dnb_ref_accept_listener.svh"
  `include "dv/model/dnb_ref_stream_listener.svh"

endpackage
