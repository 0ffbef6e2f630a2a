// dnb_axis_split_model: expected pieces of one s_axis transfer toward a partner narrower by
// 2**n (rule DW19). n = 0: the transfer itself. n > 0: piece j is byte lanes [j*P, (j+1)*P) with
// P = W >> n, moved to lanes [0, P) (compact form, every other lane and bit 0), with its TKEEP
// and TSTRB bits and the transfer's TID, TDEST and TUSER; a piece without a kept byte is not
// sent, unless the transfer has TLAST and no kept byte at all: then its last piece is sent with
// TKEEP 0. TLAST goes on the last piece sent.
class dnb_axis_split_model;

  int width_bytes;  // W, the local beat in bytes

  // Counters of the cases met (the test requires each to occur).
  int skipped_pieces;
  int empty_carriers;
  int null_transfers;

  function new(int width_bytes);
    this.width_bytes = width_bytes;
  endfunction

  function automatic void split(input xfer_t x, input int n, ref xfer_t pieces[$]);
    int    p_bytes;
    int    count;
    int    sent    [$];
    xfer_t pc;
    bit    any;
    if (n == 0) begin
      pieces.push_back(x);
      return;
    end
    p_bytes = width_bytes / (1 << n);
    count   = 1 << n;
    for (int j = 0; j < count; j++) begin
      any = 1'b0;
      for (int b = 0; b < p_bytes; b++) begin
        if (x.keep[j*p_bytes+b]) any = 1'b1;
      end
      if (any) sent.push_back(j);
      else skipped_pieces++;
    end
    if (sent.size() == 0) begin
      if (!x.last) begin
        null_transfers++;
        return;
      end
      empty_carriers++;
      sent.push_back(count - 1);
    end
    foreach (sent[i]) begin
      pc      = '0;
      pc.id   = x.id;
      pc.dest = x.dest;
      pc.user = x.user;
      pc.last = x.last && (i == sent.size() - 1);
      for (int b = 0; b < p_bytes; b++) begin
        pc.data[8*b+:8] = x.data[8*(sent[i]*p_bytes+b)+:8];
        pc.keep[b]      = x.keep[sent[i]*p_bytes+b];
        pc.strb[b]      = x.strb[sent[i]*p_bytes+b];
      end
      pieces.push_back(pc);
    end
  endfunction

endclass
