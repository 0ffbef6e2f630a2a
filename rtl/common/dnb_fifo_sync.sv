// dnb_fifo_sync: synchronous FIFO with flop storage, first-word-fall-through read side.
//
// Function: DEPTH entries of WIDTH bits (any DEPTH >= 2). A write and a read may happen in the
//   same cycle. A write is refused while the FIFO is full, even if a read frees an entry in the
//   same cycle, so that wr_ready does not depend on rd_ready.
// Latency: a word written in cycle t is at rd_data with rd_valid in cycle t + 1. count is the
//   number of stored entries, updated on the clock edge of each transfer.
// Handshakes: valid/ready on both sides. wr_ready = (count != DEPTH), rd_valid = (count != 0),
//   both from registers only. rd_data is the head entry while rd_valid is high and holds until
//   the read transfer.
// Reset: synchronous, active low; empties the FIFO. Storage is not reset.
// Storage: one dnb_clk_gate per entry; an entry's flops load wr_data on the gated edge only.
module dnb_fifo_sync #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    // Clock and reset
    input  logic                       clk,
    input  logic                       rst_n,
    // Write side
    input  logic                       wr_valid,
    output logic                       wr_ready,
    input  logic [          WIDTH-1:0] wr_data,
    // Read side
    output logic                       rd_valid,
    input  logic                       rd_ready,
    output logic [          WIDTH-1:0] rd_data,
    // Occupancy
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned ADDR_W = unsigned'((DEPTH > 1) ? $clog2(DEPTH) : 1);
  localparam int unsigned COUNT_W = unsigned'($clog2(DEPTH + 1));
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (WIDTH < 1) begin : g_bad_width
    $error("dnb_fifo_sync: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("dnb_fifo_sync: DEPTH must be at least 2");
  end

  logic [  WIDTH-1:0] mem_rd   [DEPTH];
  logic [ ADDR_W-1:0] wr_ptr_q;
  logic [ ADDR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [ ADDR_W-1:0] wr_ptr_d;
  logic [ ADDR_W-1:0] rd_ptr_d;
  logic [COUNT_W-1:0] count_d;
  logic               wr_fire;
  logic               rd_fire;

  // Handshake outputs from the occupancy register
  always_comb begin
    wr_ready = (count_q != FULL_COUNT);
    rd_valid = (count_q != '0);
    wr_fire  = wr_valid && wr_ready;
    rd_fire  = rd_valid && rd_ready;
    rd_data  = mem_rd[rd_ptr_q];
    count    = count_q;
  end

  // Pointers wrap at DEPTH - 1 (DEPTH need not be a power of 2)
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    if (wr_fire) begin
      wr_ptr_d = (wr_ptr_q == LAST_ADDR) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (rd_fire) begin
      rd_ptr_d = (rd_ptr_q == LAST_ADDR) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  always_comb begin
    count_d = count_q + COUNT_W'(wr_fire) - COUNT_W'(rd_fire);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Datapath: each entry's flops run on their own gated copy of clk, enabled in the cycle that
  // writes the entry, so a stored bit needs no write-enable multiplexer; never reset. The gate's
  // latch takes the enable while clk is low, like a flop's D input.
  for (genvar e = 0; e < DEPTH; e++) begin : g_mem
    localparam logic [ADDR_W-1:0] ENTRY = ADDR_W'(e);
    logic             entry_we;
    logic             entry_clk;
    logic [WIDTH-1:0] mem_q;

    assign entry_we = wr_fire && (wr_ptr_q == ENTRY);

    dnb_clk_gate u_clk_gate (
        .clk    (clk),
        .en     (entry_we),
        .test_en(1'b0),
        .gclk   (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      mem_q <= wr_data;
    end

    assign mem_rd[e] = mem_q;
  end

endmodule
