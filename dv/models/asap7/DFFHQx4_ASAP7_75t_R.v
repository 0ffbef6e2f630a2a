// DFFHQx4_ASAP7_75t_R: simulation model of the ASAP7 flip-flop of that name, for simulators that
// cannot read the platform's UDP-based model (Verilator). Not a project module: the name and
// pins are the platform's standard cell, which is why it has no dnb_ prefix.
// Function: Q takes D at the rising edge of CLK. No reset; the initial value is left to the
// simulator (random in the project's Verilator runs).
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
