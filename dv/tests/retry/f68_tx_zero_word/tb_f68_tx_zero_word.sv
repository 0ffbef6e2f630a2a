// tb_f68_tx_zero_word: unit test of dnb_gearbox_f68_tx in a mixed pair: a 32-byte RDI word
// (RF-control) against the 256-byte granule G of a Baseband-DFE partner (chapter "Die-to-die
// adapter", TG1 to TG4). A model of the logical PHY takes a word per strobe (random strobes) and,
// as the chapter "Logical PHY" says for blocks, sends a zero word where lp_valid is low at a word
// boundary inside a block of G bytes. Flits come with random gaps and bursts and occasional
// replay starts; each carries a 32-bit number and a checksum. Checks on the byte stream the PHY
// model sends (independent of the design's state):
//   - no zero word is inserted: a pause inside a block is closed by a PDS and zero fill up to the
//     next multiple of G (TG2), so a flit is never split and lp_valid never drops inside a block;
//   - every flit written first after a PDS starts at a multiple of G in the stream;
//   - a receiver model (TG3: cut at 68-byte steps, skip to the next G after a PDS; TG4: after a
//     bad flit test a candidate at each multiple of G) receives every flit sent, once each, in
//     increasing number order;
//   - PDS flits were written inside blocks and flits after a PDS were checked (the case was met).
// With CFG_SEL = 0 (test f68_tx_bbdfe) the same checks run on the Baseband-DFE gearbox, whose
// 256-byte word equals G: no zero word may appear, and its write network rotates the flit within
// 32 granules and repeats it over the 128-granule store.
module tb_f68_tx_zero_word #(
    parameter int CFG_SEL = 1  // 1: RF-control (32-byte word), 0: Baseband-DFE (256-byte word)
);

  import dnb_pkg::*;
  import dnb_lsm_pkg::*;

  localparam
      dnb_pkg::cfg_t CFG = (CFG_SEL != 0) ? dnb_pkg::CFG_RF_CONTROL : dnb_pkg::CFG_BASEBAND_DFE;
  localparam int WORD_BYTES = dnb_pkg::rdi_bytes(CFG);
  localparam int G_BYTES = 256;
  localparam logic [RDI_CODE_W-1:0] G_CODE = RDI_CODE_W'($clog2(G_BYTES / WORD_BYTES));
  localparam int NUM_FLITS = 6000;
  localparam int MAX_CYCLES = 200_000;
  localparam logic [31:0] SUM_SALT = 32'hC3A5_5A3C;

  logic                            clk = 1'b0;
  logic                            rst_n;
  logic                            restart;
  logic                            open_q;
  logic                            idle;
  logic                            flit_valid;
  logic                            flit_ready;
  logic         [       F68_W-1:0] flit;
  logic                            flit_replay_start;
  logic                            lp_valid;
  logic         [WORD_BYTES*8-1:0] lp_data;
  logic                            pl_trdy;
  logic                            evt_pds;

  // Stream sent by the PHY model, one byte per entry
  byte unsigned                    stream                                                   [$];
  int                              inserted_words = 0;
  int                              pds_count = 0;
  int                              pds_in_block = 0;  // PDS flits that start inside a block
  int                              errors = 0;
  // Numbers of the flits taken first after a PDS
  int                              after_pds                                                [$];
  bit                              pds_pending = 1'b0;
  int                              sent = 0;
  // The flit was taken at the last rising edge (sampled there, before the store's registers move)
  bit                              took = 1'b0;
  int                              taken = 0;  // flits the gearbox took

  always #1 clk = ~clk;

  dnb_gearbox_f68_tx #(
      .CFG(CFG)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .restart          (restart),
      .open             (open_q),
      .gran_code        (G_CODE),
      .idle             (idle),
      .flit_valid       (flit_valid),
      .flit_ready       (flit_ready),
      .flit             (flit),
      .flit_replay_start(flit_replay_start),
      .lp_valid         (lp_valid),
      .lp_data          (lp_data),
      .pl_trdy          (pl_trdy),
      .evt_pds          (evt_pds)
  );

  function automatic logic [F68_W-1:0] make_flit(int num);
    logic [F68_W-1:0] f;
    logic [     31:0] sum;
    f = '0;
    f[31:0] = unsigned'(num);
    for (int w = 1; w < 16; w++) f[32*w+:32] = $urandom();
    sum = SUM_SALT;
    for (int w = 0; w < 16; w++) sum ^= f[32*w+:32];
    f[32*16+:32] = sum;
    return f;
  endfunction

  // Number of the flit at byte offset off of the stream, or -1 if no intact flit starts there.
  function automatic int flit_at(int off);
    logic [31:0] w[17];
    logic [31:0] sum;
    if (off + F68_BYTES > stream.size()) return -1;
    for (int k = 0; k < 17; k++) begin
      w[k] = {stream[off+4*k+3], stream[off+4*k+2], stream[off+4*k+1], stream[off+4*k]};
    end
    sum = SUM_SALT;
    for (int k = 0; k < 16; k++) sum ^= w[k];
    if (sum != w[16]) return -1;
    return int'(w[0]);
  endfunction

  function automatic bit pds_at(int off);
    logic [F68_W-1:0] p;
    p = pds_flit();
    if (off + F68_BYTES > stream.size()) return 1'b0;
    for (int b = 0; b < F68_BYTES; b++) begin
      if (stream[off+b] != p[8*b+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int next_g(int off);
    return ((off + G_BYTES - 1) / G_BYTES) * G_BYTES;
  endfunction

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR: %s", msg);
  endfunction

  // PHY model: a word per strobe; a zero word in place of a missing one inside a block.
  always @(posedge clk) begin
    if (rst_n && pl_trdy) begin
      if (lp_valid) begin
        for (int b = 0; b < WORD_BYTES; b++) stream.push_back(lp_data[8*b+:8]);
      end else if ((stream.size() % G_BYTES) != 0) begin
        for (int b = 0; b < WORD_BYTES; b++) stream.push_back(8'h00);
        inserted_words++;
      end
    end
  end

  // Flits taken, and the first after each PDS. evt_pds is registered: seen high at an edge, the PDS was
  // written in the cycle before, so a flit taken in the cycle that ends at this edge follows it.
  always @(posedge clk) begin
    if (rst_n) begin
      if (evt_pds) begin
        pds_pending = 1'b1;
        pds_count++;
      end
      took = flit_valid && flit_ready;
      if (took) taken++;
      if (flit_valid && flit_ready && pds_pending) begin
        after_pds.push_back(int'(flit[31:0]));
        pds_pending = 1'b0;
      end
    end
  end

  // Source: bursts, sparse phases and gaps; a replay start now and then.
  initial begin
    int unsigned mode_left;
    int unsigned rate;
    rst_n = 1'b0;
    restart = 1'b1;
    open_q = 1'b0;
    flit_valid = 1'b0;
    flit = '0;
    flit_replay_start = 1'b0;
    pl_trdy = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
    open_q  <= 1'b1;
    mode_left = 0;
    rate = 100;
    while (sent < NUM_FLITS) begin
      @(negedge clk);
      pl_trdy = ($urandom_range(99, 0) < 55);
      if (took) begin
        took = 1'b0;
        flit_valid = 1'b0;
        flit_replay_start = 1'b0;
        sent++;
      end
      if (mode_left == 0) begin
        case ($urandom_range(
            2, 0
        ))
          0: rate = 100;
          1: rate = 30;
          default: rate = 5;
        endcase
        mode_left = $urandom_range(60, 5);
      end
      mode_left--;
      if (!flit_valid && $urandom_range(99, 0) < rate) begin
        flit = make_flit(sent);
        flit_replay_start = ($urandom_range(99, 0) < 3);
        flit_valid = 1'b1;
      end
    end
    @(negedge clk);
    flit_valid = 1'b0;
    repeat (400) begin
      @(negedge clk);
      pl_trdy = ($urandom_range(99, 0) < 55);
    end
    check();
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: tb_f68_tx_zero_word: time-out");
    $fatal(1, "time-out");
  end

  task automatic check();
    int pos;
    bit resync;
    int last;
    int first_off[int];
    int judged;
    int received;
    bit got[int];
    // Where each intact flit starts (flits sit on 4-byte granules).
    for (int off = 0; off + F68_BYTES <= stream.size(); off += GRAN_BYTES) begin
      int n;
      n = flit_at(off);
      if (n >= 0 && !first_off.exists(n)) first_off[n] = off;
    end
    // Receiver model
    pos = 0;
    resync = 1'b0;
    last = -1;
    received = 0;
    while (pos + F68_BYTES <= stream.size()) begin
      int n;
      bit is_pds;
      n = flit_at(pos);
      is_pds = pds_at(pos);
      // A PDS whose word is not the first of its block: the pause fell inside a block.
      if (is_pds && ((pos - pos % WORD_BYTES) % G_BYTES) != 0) pds_in_block++;
      if (!resync) begin
        if (is_pds) pos = next_g(pos + F68_BYTES);
        else if (n >= 0) begin
          if (n <= last) error($sformatf("flit %0d received after flit %0d", n, last));
          last   = n;
          got[n] = 1'b1;
          received++;
          pos += F68_BYTES;
        end else begin
          resync = 1'b1;
          pos = next_g(pos + F68_BYTES);
        end
      end else begin
        if (is_pds) begin
          resync = 1'b0;
          pos = next_g(pos + F68_BYTES);
        end else if (n >= 0) begin
          resync = 1'b0;
          if (n <= last) error($sformatf("flit %0d received after flit %0d", n, last));
          last   = n;
          got[n] = 1'b1;
          received++;
          pos += F68_BYTES;
        end else begin
          pos += G_BYTES;
        end
      end
    end
    // Intact flits at a multiple of G are always found.
    foreach (first_off[n]) begin
      if ((first_off[n] % G_BYTES) == 0 && !got.exists(n)) begin
        error($sformatf(
              "intact flit %0d at stream offset %0d (a multiple of G) not received", n, first_off[n]
              ));
      end
    end
    // The first flit after a PDS starts at a multiple of G.
    judged = 0;
    foreach (after_pds[i]) begin
      int n;
      n = after_pds[i];
      if (first_off.exists(n)) begin
        judged++;
        if ((first_off[n] % G_BYTES) != 0) begin
          error($sformatf(
                "flit %0d, the first after a PDS, starts at stream offset %0d (%0d %s)",
                n,
                first_off[n],
                first_off[n] % G_BYTES,
                "past a multiple of G"
                ));
        end
      end
    end
    $display("tb_f68_tx_zero_word: %0d flits, %0d stream bytes, %0d zero words inserted, %0d PDS,",
             sent, stream.size(), inserted_words, pds_count);
    $display("  %0d flits after a PDS checked, %0d intact flits found, %0d received", judged,
             first_off.size(), received);
    $display("  %0d PDS flits inside a block", pds_in_block);
    if (inserted_words != 0) error($sformatf("%0d zero words inserted", inserted_words));
    if (received != taken) error($sformatf("%0d flits taken, %0d received", taken, received));
    if (G_BYTES > WORD_BYTES && pds_in_block < 20) error("too few PDS flits inside a block");
    if (judged < 20) error("too few flits after a PDS checked");
    if (errors == 0) begin
      $display("TEST PASSED: tb_f68_tx_zero_word");
    end else begin
      $display("TEST FAILED: tb_f68_tx_zero_word: %0d errors", errors);
      $fatal(1, "checks failed");
    end
    $finish;
  endtask

endmodule
