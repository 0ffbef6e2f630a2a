// dnb_link_if: link status bundle from the adapter link state manager to the protocol layer (lclk).
// link_up is high in ACTIVE after the parameter exchange; while it is low no message is sent.
// credits_load pulses for one cycle as link_up rises, with the partner's advertised pool sizes on
// partner_pools: the transmit bridge loads its credit counters from them. epoch increments at every
// link-down (link_up falling), so the bridges can tell responses of an old link from new ones.
// width_mismatch: the partner's protocol data width differs; the link trains but the protocol layer
// answers every AXI request with SLVERR. narrow_log2: log2 of the local protocol data width over
// the partner's when the partner's is narrower (0: equal or wider, 1: half, 2: quarter); fixed
// while link_up is high; the data-width converters of the wider die read it (dnb_pkg::narrow_code).
// fec: F256 with FEC in use (30 payload units per flit; fixed while link_up is high).
// partner_stack_id: the stack ID the partner accepts,
// sent in every transmitted flit. proto_down_req (protocol layer to LSM): held while the protocol
// layer's AXI-side state is in reset, so the link goes down and no old-epoch response can match a
// new tag. Modports: lsm (drives the status), proto_in (reads it), proto_down (drives
// proto_down_req); every signal has exactly one driving modport.
interface dnb_link_if;
  localparam int EPOCH_W = 4;

  logic link_up;
  logic credits_load;
  dnb_pkg::credits_t partner_pools;
  dnb_pkg::flit_fmt_e flit_fmt;
  logic [EPOCH_W-1:0] epoch;
  logic width_mismatch;
  logic [dnb_pkg::NARROW_LOG2_W-1:0] narrow_log2;
  logic raw_mode;  // Raw format: credit counters saturate and flag instead of assert
  logic fec;  // F256 with FEC: 30 payload units per flit
  logic partner_stack_id;
  logic proto_down_req;

  modport lsm(
      output link_up,
      output credits_load,
      output partner_pools,
      output flit_fmt,
      output epoch,
      output width_mismatch,
      output narrow_log2,
      output raw_mode,
      output fec,
      output partner_stack_id,
      input proto_down_req
  );
  // Readers of the link status (the TX and RX bridges and their lclk halves). No protocol-layer
  // modport both reads the status and drives proto_down_req, so that a unit passing its status
  // port down to a submodule never makes that submodule a second driver of proto_down_req.
  modport proto_in(
      input link_up,
      input credits_load,
      input partner_pools,
      input flit_fmt,
      input epoch,
      input width_mismatch,
      input narrow_log2,
      input raw_mode,
      input fec,
      input partner_stack_id
  );
  // The one driver of proto_down_req in the protocol layer (the TX bridge top).
  modport proto_down(output proto_down_req);
endinterface
