// dnb_fifo_async: asynchronous FIFO with gray-coded pointers and flop storage.
// Storage: one dnb_clk_gate per entry; an entry's flops load wr_data on the gated edge only.
//
// Function: DEPTH entries of WIDTH bits written in wr_clk and read in rd_clk. Each side keeps
//   a binary pointer one bit wider than the address and its gray code in a register; only the
//   gray pointers cross, each through dnb_cdc_sync, so one bit changes per step and a sampled
//   pointer is always a value the other side has held. Full compares the write pointer with the
//   synchronized read pointer, empty the read pointer with the synchronized write pointer; both
//   are conservative (the other side's progress shows up late, never early).
// Latency: a word written on a wr_clk edge is visible at rd_valid SYNC_STAGES to
//   SYNC_STAGES + 1 rd_clk cycles later; freed space reaches wr_ready after as many wr_clk cycles.
// Handshakes: valid/ready on both sides. The read side is first-word-fall-through: rd_data is the
//   head entry while rd_valid is high. wr_ready and rd_valid are functions of registers only.
// Reset: both sides reset in the same reset event (see dnb_rst_sync); the FIFO is then empty.
module dnb_fifo_async #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Write clock domain
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    // Read clock domain
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  localparam int unsigned ADDR_W = unsigned'((DEPTH > 1) ? $clog2(DEPTH) : 1);
  localparam int unsigned PTR_W = ADDR_W + 1;

  if (WIDTH < 1) begin : g_bad_width
    $error("dnb_fifo_async: WIDTH must be at least 1");
  end
  if ((DEPTH < 4) || ((DEPTH & (DEPTH - 1)) != 0)) begin : g_bad_depth
    $error("dnb_fifo_async: DEPTH must be a power of 2 and at least 4");
  end
  if (SYNC_STAGES < 2) begin : g_bad_stages
    $error("dnb_fifo_async: SYNC_STAGES must be at least 2");
  end

  function automatic logic [PTR_W-1:0] bin_to_gray(input logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  // Storage: written in wr_clk, read through the head mux in rd_clk. An entry is read only after
  // its write pointer has crossed, so it is stable whenever rd_data uses it.
  logic [WIDTH-1:0] mem_rd        [DEPTH];

  // Write domain state
  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] wr_bin_d;
  logic [PTR_W-1:0] wr_gray_d;
  logic [PTR_W-1:0] rd_gray_wrclk;
  logic [PTR_W-1:0] full_pattern;
  logic             wr_fire;

  // Read domain state
  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] rd_bin_d;
  logic [PTR_W-1:0] rd_gray_d;
  logic [PTR_W-1:0] wr_gray_rdclk;
  logic             rd_fire;

  // ---------------------------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------------------------
  // Full when the write pointer is one lap ahead: the two top gray bits differ, the rest agree.
  always_comb begin
    full_pattern = rd_gray_wrclk ^ {2'b11, {(PTR_W - 2) {1'b0}}};
    wr_ready     = (wr_gray_q != full_pattern);
    wr_fire      = wr_valid && wr_ready;
  end

  always_comb begin
    wr_bin_d  = wr_bin_q + PTR_W'(wr_fire);
    wr_gray_d = bin_to_gray(wr_bin_d);
  end

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else begin
      wr_bin_q  <= wr_bin_d;
      wr_gray_q <= wr_gray_d;
    end
  end

  // Each entry's flops run on their own gated copy of wr_clk, enabled in the cycle that writes
  // the entry, so a stored bit needs no write-enable multiplexer. The gate's latch takes the
  // enable while wr_clk is low, from wr_fire and the pointer of the cycle, like a flop's D input.
  for (genvar e = 0; e < DEPTH; e++) begin : g_mem
    localparam logic [ADDR_W-1:0] ENTRY = ADDR_W'(e);
    logic             entry_we;
    logic             entry_clk;
    logic [WIDTH-1:0] mem_q;

    assign entry_we = wr_fire && (wr_bin_q[ADDR_W-1:0] == ENTRY);

    dnb_clk_gate u_clk_gate (
        .clk    (wr_clk),
        .en     (entry_we),
        .test_en(1'b0),
        .gclk   (entry_clk)
    );

    // Datapath only: loaded on the gated edge, never reset.
    always_ff @(posedge entry_clk) begin
      mem_q <= wr_data;
    end

    assign mem_rd[e] = mem_q;
  end

  dnb_cdc_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (rd_gray_wrclk)
  );

  // ---------------------------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_valid = (rd_gray_q != wr_gray_rdclk);
    rd_fire  = rd_valid && rd_ready;
    rd_data  = mem_rd[rd_bin_q[ADDR_W-1:0]];
  end

  always_comb begin
    rd_bin_d  = rd_bin_q + PTR_W'(rd_fire);
    rd_gray_d = bin_to_gray(rd_bin_d);
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else begin
      rd_bin_q  <= rd_bin_d;
      rd_gray_q <= rd_gray_d;
    end
  end

  dnb_cdc_sync #(
      .WIDTH (PTR_W),
      .STAGES(SYNC_STAGES)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (wr_gray_rdclk)
  );

endmodule
