// dnb_afe_sb_channel: behavioural model of the sideband of one direction (testbench only): the
// transmitting die's serializer, the channel and the receiving die's deserializer, per module.
// Every transmit sideband-clock cycle the serializer takes the word of afe_sb_tx_data (bit 0 first
// in time) into a bit buffer; every receive sideband-clock cycle the deserializer delivers the
// next 8 bits on afe_sb_rx_data. The receive word boundary is sb_bit_offset[m] bits away from the
// transmit one, and the delay is sb_delay_words[m] words plus that offset. Random
// (sb_err_ppm) and directed (add_sb_error) bit errors are applied to the delivered words; sb_cut
// replaces the transmitted bits by idle (0). The two sideband clocks should have equal periods;
// an elastic buffer under- or overflow (unequal periods) re-centres the buffer and is counted in
// sb_slips. Knobs: dnb_tb_afe_if.
module dnb_afe_sb_channel #(
    parameter int TX_NM = 1,
    parameter int RX_NM = 1,
    parameter int SBW   = 8
) (
    // Transmitting die: sideband clock and serializer words
    input  logic                         tx_clk,
    input  logic         [TX_NM*SBW-1:0] afe_sb_tx_data,
    // Receiving die: sideband clock and deserializer words
    input  logic                         rx_clk,
    output logic         [RX_NM*SBW-1:0] afe_sb_rx_data,
    // Knobs and observations
           dnb_tb_afe_if                 knobs
);

  localparam int BUF_BITS = 1024;
  localparam int MAX_FILL = BUF_BITS - 4 * SBW;

  if (SBW != 8) begin : g_bad_width
    $error("dnb_afe_sb_channel: the model supports 8-bit sideband words only");
  end

  bit     bits  [RX_NM] [BUF_BITS];
  longint wr_bit[RX_NM];
  longint rd_bit[RX_NM];
  bit     primed[RX_NM];

  initial begin
    for (int m = 0; m < RX_NM; m++) begin
      wr_bit[m] = 0;
      rd_bit[m] = 0;
      primed[m] = 1'b0;
      for (int i = 0; i < BUF_BITS; i++) bits[m][i] = 1'b0;
    end
    afe_sb_rx_data = '0;
  end

  // Serializer: one word per transmit sideband clock.
  always @(posedge tx_clk) begin
    for (int m = 0; m < RX_NM; m++) begin
      logic [SBW-1:0] word;
      word = (m < TX_NM && !knobs.sb_cut[m]) ? afe_sb_tx_data[m*SBW+:SBW] : '0;
      for (int i = 0; i < SBW; i++) bits[m][int'((wr_bit[m]+longint'(i))%BUF_BITS)] = word[i];
      wr_bit[m] = wr_bit[m] + SBW;
    end
  end

  // Deserializer: one word per receive sideband clock.
  always @(posedge rx_clk) begin
    for (int m = 0; m < RX_NM; m++) begin
      logic [SBW-1:0] word;
      longint need;
      longint fill;
      longint index;
      need = longint'(knobs.sb_delay_words[m] < 1 ? 1 : knobs.sb_delay_words[m]) * SBW +
          longint'(knobs.sb_bit_offset[m] % SBW);
      word = '0;
      if (!primed[m] && wr_bit[m] >= need + SBW) begin
        rd_bit[m] = wr_bit[m] - need;
        primed[m] = 1'b1;
      end
      if (primed[m]) begin
        fill = wr_bit[m] - rd_bit[m];
        if (fill < SBW || fill > MAX_FILL) begin
          knobs.sb_slips++;
          primed[m] = 1'b0;
        end else begin
          for (int i = 0; i < SBW; i++) word[i] = bits[m][int'((rd_bit[m]+longint'(i))%BUF_BITS)];
          rd_bit[m] = rd_bit[m] + SBW;
        end
      end
      index = knobs.sb_words[m];
      knobs.sb_words[m] = index + 1;
      if (knobs.sb_err_ppm[m] != 0 && int'($urandom % 1000000) < knobs.sb_err_ppm[m]) begin
        int bit_idx;
        bit_idx = int'($urandom % unsigned'(SBW));
        word[bit_idx] = ~word[bit_idx];
        knobs.sb_errors++;
      end
      for (int k = 0; k < knobs.MAX_SB_ERRORS; k++) begin
        if (knobs.sb_err_armed[k] && knobs.sb_err_module[k] == m &&
            knobs.sb_err_index[k] <= index) begin
          if (knobs.sb_err_index[k] == index) begin
            word ^= knobs.sb_err_mask[k];
            knobs.sb_errors++;
          end
          knobs.sb_err_armed[k] = 1'b0;
        end
      end
      afe_sb_rx_data[m*SBW+:SBW] <= word;
    end
  end

endmodule
