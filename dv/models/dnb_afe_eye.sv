// dnb_afe_eye: receive-eye model of the front end for margin tests (simulation only).
//
// Function: each of NL lanes has an eye in the plane of the receiver offsets of chapter "Analog
//   front-end ports" ("Receiver margin offsets"): error-free while the sampling phase offset is in
//   [-left, right] and the reference-voltage offset in [-down, up] (steps), set per lane by the
//   test with set_eye. Outside, every bit of the lane's word flips with probability
//   min(1, e * SLOPE_PERMILLE / 1000), e the distance beyond the edge in steps (the larger of the
//   two axes). For SETTLE_CYCLES cycles after a change of a lane's offsets the lane's bits flip
//   with probability 1/2 (the receiver has not settled). rx_data is tx_data one cycle later with
//   the flips applied; flipped_words counts words with a flip per lane (for the test's checks).
// Latency: 1 cycle. Handshakes: none.
module dnb_afe_eye #(
    parameter int NL = 18,
    parameter int W = 16,
    parameter int OFS_W = 5,
    parameter int SLOPE_PERMILLE = 60,
    parameter int SETTLE_CYCLES = 6
) (
    input  logic                clk,
    // Lane words from the channel and the receiver offsets
    input  logic [    NL*W-1:0] tx_data,
    input  logic [NL*OFS_W-1:0] phase_ofs,
    input  logic [NL*OFS_W-1:0] vref_ofs,
    // Received lane words
    output logic [    NL*W-1:0] rx_data
);

  int                         eye_left     [NL];
  int                         eye_right    [NL];
  int                         eye_down     [NL];
  int                         eye_up       [NL];
  int                         settle_left  [NL];
  int unsigned                flipped_words[NL];
  logic        [NL*OFS_W-1:0] phase_prev;
  logic        [NL*OFS_W-1:0] vref_prev;

  initial begin
    for (int i = 0; i < NL; i++) begin
      eye_left[i]      = 1000;
      eye_right[i]     = 1000;
      eye_down[i]      = 1000;
      eye_up[i]        = 1000;
      settle_left[i]   = 0;
      flipped_words[i] = 0;
    end
  end

  // Eye of one lane in offset steps (each at least 0).
  task automatic set_eye(input int lane, input int left, input int right, input int down,
                         input int up);
    eye_left[lane]  = left;
    eye_right[lane] = right;
    eye_down[lane]  = down;
    eye_up[lane]    = up;
  endtask

  // Steps beyond the eye edge at the given offsets (0 inside the eye).
  function automatic int excess(input int lane, input int ph, input int vr);
    int e_ph;
    int e_vr;
    e_ph = 0;
    e_vr = 0;
    if (ph < -eye_left[lane]) e_ph = -eye_left[lane] - ph;
    if (ph > eye_right[lane]) e_ph = ph - eye_right[lane];
    if (vr < -eye_down[lane]) e_vr = -eye_down[lane] - vr;
    if (vr > eye_up[lane]) e_vr = vr - eye_up[lane];
    return (e_ph > e_vr) ? e_ph : e_vr;
  endfunction

  always @(posedge clk) begin
    for (int i = 0; i < NL; i++) begin
      int ph;
      int vr;
      int p_milli;
      logic [W-1:0] flips;
      ph = int'($signed(phase_ofs[i*OFS_W+:OFS_W]));
      vr = int'($signed(vref_ofs[i*OFS_W+:OFS_W]));
      if (phase_ofs[i*OFS_W+:OFS_W] != phase_prev[i*OFS_W+:OFS_W] ||
          vref_ofs[i*OFS_W+:OFS_W] != vref_prev[i*OFS_W+:OFS_W]) begin
        settle_left[i] = SETTLE_CYCLES;
      end
      if (settle_left[i] > 0) begin
        p_milli = 500;
        settle_left[i] = settle_left[i] - 1;
      end else begin
        p_milli = excess(i, ph, vr) * SLOPE_PERMILLE;
        if (p_milli > 1000) p_milli = 1000;
      end
      flips = '0;
      if (p_milli > 0) begin
        for (int b = 0; b < W; b++) begin
          flips[b] = (int'($urandom_range(999)) < p_milli);
        end
      end
      if (flips != '0) flipped_words[i] = flipped_words[i] + 1;
      rx_data[i*W+:W] <= tx_data[i*W+:W] ^ flips;
    end
    phase_prev <= phase_ofs;
    vref_prev  <= vref_ofs;
  end

endmodule
