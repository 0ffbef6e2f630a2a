// fifo_sync_harness: drives one dnb_fifo_sync with random traffic and random backpressure and
// checks it against a queue model written from the cell's specification.
//
// Checked every cycle (pre-edge values): count equals the model's occupancy, rd_valid equals
// "model not empty", wr_ready equals "model not full", rd_data equals the model's head. Transfers
// update the model. A synchronous reset (rst_n low at a clock edge) empties the model.
// The test sets the write and read probabilities (percent) through wr_pct and rd_pct.
module fifo_sync_harness #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 5
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned wr_pct,
    input  int unsigned rd_pct,
    output int unsigned words_read,
    output int unsigned full_cycles,
    output int unsigned empty_cycles,
    output int unsigned model_size
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               wr_valid;
  logic               wr_ready;
  logic [  WIDTH-1:0] wr_data;
  logic               rd_valid;
  logic               rd_ready;
  logic [  WIDTH-1:0] rd_data;
  logic [COUNT_W-1:0] count;

  dnb_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (count)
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
    $display("TEST FAILED: fifo_sync W%0d D%0d: %s", WIDTH, DEPTH, msg);
    $fatal(1, "fifo_sync check failed");
  endtask

  // Checks on the values seen just before each clock edge, then the model update.
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (32'(count) != unsigned'(model.size())) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (rd_valid != (model.size() != 0)) begin
        fail($sformatf("rd_valid %0b with %0d words stored", rd_valid, model.size()));
      end
      if (wr_ready != (unsigned'(model.size()) != DEPTH)) begin
        fail($sformatf("wr_ready %0b with %0d words stored", wr_ready, model.size()));
      end
      if (rd_valid && (rd_data != model[0])) begin
        fail($sformatf("rd_data %h, expected %h", rd_data, model[0]));
      end
      if (unsigned'(model.size()) == DEPTH) begin
        full_cycles <= full_cycles + 1;
      end
      if (model.size() == 0) begin
        empty_cycles <= empty_cycles + 1;
      end
      if (rd_valid && rd_ready) begin
        void'(model.pop_front());
        words_read <= words_read + 1;
      end
      if (wr_valid && wr_ready) begin
        model.push_back(wr_data);
      end
    end
  end

  always @(posedge clk) begin
    model_size <= unsigned'(model.size());
  end

  // Writer: keeps valid and data until accepted (valid/ready rule), else a new random choice.
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_data  <= random_word();
    end else if (!wr_valid || wr_ready) begin
      wr_valid <= ($urandom_range(99) < wr_pct);
      wr_data  <= random_word();
    end
  end

  // Reader: ready may change in any cycle.
  always @(posedge clk) begin
    rd_ready <= ($urandom_range(99) < rd_pct);
  end

  initial begin
    words_read   = 0;
    full_cycles  = 0;
    empty_cycles = 0;
  end

endmodule
