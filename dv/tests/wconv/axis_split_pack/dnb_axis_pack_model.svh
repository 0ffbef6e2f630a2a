// dnb_axis_pack_model: expected m_axis transfers from the partner's narrower transfers (pieces)
// on a link narrower by 2**n (rule DW20 and the RX bridge chapter, section "Stream output").
// n = 0: each piece is a transfer. n > 0: pieces of one TID and TDEST are packed, piece k into
// byte lanes [k*P, (k+1)*P) (only the piece's lanes [0, P) count), until a piece with TLAST or
// the 2**n-th piece; TUSER is the first piece's, TLAST the last one's. A piece of another TID or
// TDEST first sends the partial transfer (TLAST 0, lanes not filled: data, TKEEP and TSTRB 0);
// so does a link loss (close), before any later piece.
class dnb_axis_pack_model;

  int    width_bytes;
  xfer_t partial;
  int    filled;  // pieces in the partial transfer, 0: none

  int    flushes_other;
  int    flushes_loss;
  int    full_transfers;

  function new(int width_bytes);
    this.width_bytes = width_bytes;
    this.filled      = 0;
  endfunction

  function automatic void close(ref xfer_t out[$]);
    if (filled != 0) begin
      partial.last = 1'b0;
      out.push_back(partial);
      filled = 0;
      flushes_loss++;
    end
  endfunction

  function automatic void push(input xfer_t pc, input int n, ref xfer_t out[$]);
    int    p_bytes;
    xfer_t t;
    p_bytes = width_bytes / (1 << n);
    if (n == 0) begin
      t = '0;
      for (int b = 0; b < width_bytes; b++) begin
        t.data[8*b+:8] = pc.data[8*b+:8];
        t.keep[b]      = pc.keep[b];
        t.strb[b]      = pc.strb[b];
      end
      t.last = pc.last;
      t.id   = pc.id;
      t.dest = pc.dest;
      t.user = pc.user;
      out.push_back(t);
      return;
    end
    if (filled != 0 && (pc.id != partial.id || pc.dest != partial.dest)) begin
      partial.last = 1'b0;
      out.push_back(partial);
      filled = 0;
      flushes_other++;
    end
    if (filled == 0) begin
      partial      = '0;
      partial.id   = pc.id;
      partial.dest = pc.dest;
      partial.user = pc.user;
    end
    for (int b = 0; b < p_bytes; b++) begin
      partial.data[8*(filled*p_bytes+b)+:8] = pc.data[8*b+:8];
      partial.keep[filled*p_bytes+b]        = pc.keep[b];
      partial.strb[filled*p_bytes+b]        = pc.strb[b];
    end
    filled++;
    if (pc.last || filled == (1 << n)) begin
      partial.last = pc.last;
      out.push_back(partial);
      if (!pc.last) full_transfers++;
      filled = 0;
    end
  endfunction

endclass
