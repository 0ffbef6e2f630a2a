// dnb_ram_1p: single-port synchronous RAM wrapper (one read or write per cycle).
//
// Function: DEPTH words of WIDTH bits, no write mask. req && we writes wdata at addr; req && !we
//   reads addr. Arrays of at most 4,096 bits are flops (a behavioural array). Larger arrays are
//   built from ASAP7 SRAM macros (dnb_ram_1p_asap7) when SYNTHESIS is defined (Yosys and the
//   layout flow) or DNB_RAM_MACROS is defined (simulation of the macro path with the macro
//   models); otherwise they stay behavioural.
// Latency: rdata is valid the cycle after req && !we. RDATA_HOLD = 1 (default): rdata then holds
//   until the next read, writes and idle cycles included. RDATA_HOLD = 0 saves the capture
//   register of the macro path; rdata is then defined only in the cycle after the read, and the
//   simulation model drives X on the other cycles so that a caller relying on more shows up.
// Handshakes: none. addr must be below DEPTH when req is high.
module dnb_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit RDATA_HOLD = 1'b1
) (
    // Clock
    input  logic                     clk,
    // Access port
    input  logic                     req,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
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
    $error("dnb_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_bad_depth
    $error("dnb_ram_1p: DEPTH must be at least 2");
  end

  if (USE_MACROS) begin : g_macro
    dnb_ram_1p_asap7 #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .RDATA_HOLD(RDATA_HOLD)
    ) u_macro (
        .clk  (clk),
        .req  (req),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] rdata_q;
    logic             rd_en;
    logic             wr_en;

    assign rd_en = req && !we;
    assign wr_en = req && we;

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

        assign word_we = wr_en && (addr == ADDR);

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
          .en     (rd_en),
          .test_en(1'b0),
          .gclk   (rd_clk)
      );

      always_ff @(posedge rd_clk) begin
        rdata_q <= mem_rd[addr];
      end
    end else begin : g_array
      logic [WIDTH-1:0] mem_q[DEPTH];

      always_ff @(posedge clk) begin
        if (wr_en) begin
          mem_q[addr] <= wdata;
        end
        if (rd_en) begin
          rdata_q <= mem_q[addr];
        end
      end
    end

`ifndef SYNTHESIS
    if (!RDATA_HOLD) begin : g_sim_no_hold
      // Simulation only: rdata is undefined except in the cycle after a read.
      logic rd_fresh_q;
      always_ff @(posedge clk) begin
        rd_fresh_q <= rd_en;
      end
      assign rdata = rd_fresh_q ? rdata_q : 'x;
    end else begin : g_sim_hold
      assign rdata = rdata_q;
    end
`else
    assign rdata = rdata_q;
`endif
  end

endmodule
