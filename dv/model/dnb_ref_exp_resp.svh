// dnb_ref_exp_resp: the response the reference model expects on a die's AXI4 subordinate port for
// one accepted request (chapter "Protocol layer"). For a write: exactly one B, with BID = the
// original AWID; for a read (is_read): exactly one R burst of ARLEN + 1 beats with RID = the
// original ARID and RLAST on the last beat only. Both in acceptance order among the requests of the
// same ID and direction (section "Per-ID order and tag release").
//   RSP_PARTNER  the request was forwarded (wr or rd): BRESP, or RDATA, RRESP and RUSER per beat,
//                are what the partner's memory returned to the replayed request, and the response
//                cannot come before that.
//   RSP_SLVERR   the request was answered locally: link not usable at acceptance or an AXI
//                rule broken (section "AXI rule checks", rule number in rule): BRESP = SLVERR, or
//                every R beat RRESP = SLVERR with RDATA = 0.
// at_risk: the link was lost while the request was outstanding ("Link loss and epochs"): BRESP is
//   SLVERR, or the partner's response if the partner had answered before the loss; a read returns
//   a prefix of the partner's beats followed by SLVERR beats with RDATA = 0 and RUSER = 0.
// Data-width conversion (section "Data-width conversion"), conv:
//   CONV_NONE   equal widths: wr or rd is the one request at the partner;
//   CONV_SPLIT  the requester is the wider die: wr_pieces or rd_pieces are the bursts at the
//               partner's manager port in order (wr, rd the first); the B is the worst BRESP of
//               the pieces and the R beats are packed from the pieces' beats;
//   CONV_PLACE  the requester is the narrower die: wr or rd is the one request, its W beats placed
//               in the byte lanes of each beat's address, its R beats compacted back.
// wide_bytes and narrow_bytes are the two dies' bus widths in bytes.
class dnb_ref_exp_resp;

  typedef enum int {
    RSP_PARTNER,
    RSP_SLVERR
  } kind_e;

  typedef enum int {
    CONV_NONE,
    CONV_SPLIT,
    CONV_PLACE
  } conv_e;

  int die;  // die whose subordinate port accepted the request
  bit is_read = 1'b0;
  int id;  // original AWID or ARID
  longint seq;  // acceptance number at the port, from 0
  kind_e kind;
  int rule = 0;  // AXI rule broken (RSP_SLVERR), 0 for none
  bit at_risk = 1'b0;
  dnb_ref_exp_write wr;  // the forwarded write (RSP_PARTNER), else null
  dnb_ref_exp_read rd;  // the forwarded read (RSP_PARTNER), else null
  conv_e conv = CONV_NONE;
  int wide_bytes = 0;
  int narrow_bytes = 0;
  dnb_ref_exp_write wr_pieces[$];  // CONV_SPLIT: the pieces of the write
  dnb_ref_exp_read rd_pieces[$];  // CONV_SPLIT: the pieces of the read
  dnb_axi_txn txn;  // the request as the manager agent accepted it
  realtime accept_time = 0;

  function string text();
    string how;
    if (kind == RSP_PARTNER) how = "forwarded";
    else how = $sformatf("local SLVERR, rule %0d", rule);
    if (conv == CONV_SPLIT)
      how = {how, $sformatf(", split into %0d", wr_pieces.size() + rd_pieces.size())};
    if (conv == CONV_PLACE) how = {how, ", placed by address"};
    if (at_risk) how = {how, ", at risk of link loss"};
    return $sformatf(
        "die %s %s #%0d ID %0h (%s)",
        dnb_ref_exp_write::die_name(
            die
        ),
        is_read ? "read" : "write",
        seq,
        id,
        how
    );
  endfunction

endclass
