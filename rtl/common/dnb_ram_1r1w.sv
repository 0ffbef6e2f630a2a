// dnb_ram_1r1w: RAM wrapper with one write port and one read port on one clock.
//
// Function: DEPTH words of WIDTH bits. we writes wdata at waddr; re reads raddr; both may happen
//   in the same cycle. A read of the address written in the same cycle returns the OLD data
//   (callers that need the new data bypass it themselves). Arrays of at most 4,096 bits are
//   flops; larger arrays use ASAP7 register-file macros (dnb_ram_1r1w_asap7) when SYNTHESIS or
//   DNB_RAM_MACROS is defined, and stay behavioural otherwise.
// Latency: rdata valid the cycle after re; a write is visible to reads from the next cycle on.
//   RDATA_HOLD = 1 (default): rdata holds until the next read. COLLISION_OLD_DATA = 1 (default):
//   same-cycle same-address read returns the old data. Setting either to 0 removes registers from
//   the macro path (a WIDTH-bit capture register; a write register and bypass) for callers that
//   never need the behaviour; the simulation model then drives X where the data is undefined
//   (cycles after a cycle without a read; a same-address read and write).
// Handshakes: none. Addresses must be below DEPTH when their enable is high.
module dnb_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit RDATA_HOLD = 1'b1,
    parameter bit COLLISION_OLD_DATA = 1'b1
) (
    // Clock
    input  logic                     clk,
    // Write port
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    // Read port
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  // Arrays above this size go to macros when the macro library is in use.
  localparam longint unsigned FLOP_ARRAY_MAX_BITS = 4096;
`ifdef SYNTHESIS
  localparam bit MACRO_LIBRARY = 1'b1;
`elsif DNB_RAM_MACROS
  localparam bit MACRO_LIBRARY = 1'b1;
`else
  localparam bit MACRO_LIBRARY = 1'b0;
`endif
  localparam bit USE_MACROS = MACRO_LIBRARY && (64'(WIDTH) * 64'(DEPTH) > FLOP_ARRAY_MAX_BITS);

  if (WIDTH < 1) begin : g_bad_width
    $error("dnb_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("dnb_ram_1r1w: DEPTH must be at least 2");
  end

  if (USE_MACROS) begin : g_macro
    dnb_ram_1r1w_asap7 #(
        .WIDTH             (WIDTH),
        .DEPTH             (DEPTH),
        .RDATA_HOLD        (RDATA_HOLD),
        .COLLISION_OLD_DATA(COLLISION_OLD_DATA)
    ) u_macro (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] rdata_q;

    // Datapath only, never reset. An array of at most FLOP_ARRAY_MAX_BITS (flops in the
    // netlist): each word and the read register run on their own gated copy of clk, enabled in
    // the cycle that writes (reads) them, so a stored bit needs no write-enable multiplexer;
    // all gated edges are rising edges of clk, so a read samples the array before this edge's
    // write (old data). A larger array here is the behavioural stand-in for the macros of a
    // build without them (simulation only), kept as one array so that it simulates fast.
    if (64'(WIDTH) * 64'(DEPTH) <= FLOP_ARRAY_MAX_BITS) begin : g_gated
      logic [WIDTH-1:0] mem_rd [DEPTH];
      logic             rd_clk;

      for (genvar a = 0; a < DEPTH; a++) begin : g_word
        localparam logic [$clog2(DEPTH)-1:0] ADDR = $clog2(DEPTH)'(a);
        logic             word_we;
        logic             word_clk;
        logic [WIDTH-1:0] mem_q;

        assign word_we = we && (waddr == ADDR);

        dnb_clk_gate u_clk_gate (
            .clk    (clk),
            .en     (word_we),
            .test_en(1'b0),
            .gclk   (word_clk)
        );

        always_ff @(posedge word_clk) begin
          mem_q <= wdata;
        end

        assign mem_rd[a] = mem_q;
      end

      dnb_clk_gate u_rd_clk_gate (
          .clk    (clk),
          .en     (re),
          .test_en(1'b0),
          .gclk   (rd_clk)
      );

      always_ff @(posedge rd_clk) begin
        rdata_q <= mem_rd[raddr];
      end
    end else begin : g_array
      logic [WIDTH-1:0] mem_q[DEPTH];

      always_ff @(posedge clk) begin
        if (we) begin
          mem_q[waddr] <= wdata;
        end
        if (re) begin
          rdata_q <= mem_q[raddr];
        end
      end
    end

`ifndef SYNTHESIS
    // Simulation only: X where the macro path would leave the data undefined.
    logic rd_fresh_q;
    logic collision_q;
    logic defined;
    always_ff @(posedge clk) begin
      if (re) begin
        collision_q <= we && (waddr == raddr);
      end
      rd_fresh_q <= re;
    end
    assign defined = (RDATA_HOLD || rd_fresh_q) && (COLLISION_OLD_DATA || !collision_q);
    assign rdata   = defined ? rdata_q : 'x;
`else
    assign rdata = rdata_q;
`endif
  end

endmodule
