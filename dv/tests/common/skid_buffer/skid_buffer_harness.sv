// skid_buffer_harness: drives one dnb_skid_buffer with random traffic and random backpressure
// and checks it against a two-entry queue model written from the cell's specification.
//
// Checked every cycle (pre-edge values): out_valid equals "model not empty", in_ready equals
// "fewer than two words stored" (the skid register is free), out_data equals the model's head.
// A synchronous reset (rst_n low at a clock edge) empties the model.
module skid_buffer_harness #(
    parameter int unsigned WIDTH = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned in_pct,
    input  int unsigned out_pct,
    output int unsigned words_out,
    output int unsigned full_cycles,
    output int unsigned model_size
);

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  dnb_skid_buffer #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic [WIDTH-1:0] model[$];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  task automatic fail(input string msg);
    $display("TEST FAILED: skid_buffer W%0d: %s", WIDTH, msg);
    $fatal(1, "skid_buffer check failed");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid != (model.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d words stored", out_valid, model.size()));
      end
      if (in_ready != (model.size() < 2)) begin
        fail($sformatf("in_ready %0b with %0d words stored", in_ready, model.size()));
      end
      if (out_valid && (out_data != model[0])) begin
        fail($sformatf("out_data %h, expected %h", out_data, model[0]));
      end
      if (model.size() == 2) begin
        full_cycles <= full_cycles + 1;
      end
      if (out_valid && out_ready) begin
        void'(model.pop_front());
        words_out <= words_out + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
  end

  always @(posedge clk) begin
    model_size <= unsigned'(model.size());
  end

  // Sender: keeps valid and data until accepted.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data  <= random_word();
    end else if (!in_valid || in_ready) begin
      in_valid <= ($urandom_range(99) < in_pct);
      in_data  <= random_word();
    end
  end

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < out_pct);
  end

  initial begin
    words_out   = 0;
    full_cycles = 0;
  end

endmodule
