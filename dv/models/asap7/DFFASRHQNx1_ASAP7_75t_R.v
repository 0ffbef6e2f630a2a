// DFFASRHQNx1_ASAP7_75t_R: simulation model of the ASAP7 flip-flop of that name (inverted output,
// asynchronous active-low reset and set), for simulators that cannot read the platform's UDP-based
// model (Verilator). Not a project module: the name and pins are the platform's standard cell,
// which is why it has no dnb_ prefix.
// Function: QN = !Q. RESETN low forces Q = 0 (QN = 1) and SETN low forces Q = 1 (QN = 0) at once,
// without a clock; with both low, set wins, as in the platform's model (altos_dff_sr_0 on the
// inverted state). Otherwise Q takes D at the rising edge of CLK.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
