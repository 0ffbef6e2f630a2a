// dnb_afe_sb_channel: behavioural model of the sideband of one direction (testbench only): the
// transmitting die's serializer, the channel and the receiving die's deserializer, per module.
// Every transmit sideband-clock cycle the serializer takes the word of afe_sb_tx_data (bit 0 first
// in time) into a bit buffer; every receive sideband-clock cycle the deserializer delivers the
// next 8 bits on afe_sb_rx_data. The receive word boundary is sb_bit_offset[m] bits away from the
// transmit one, and the delay is sb_delay_words[m] words plus that offset. Random
// (sb_err_ppm) and directed (add_sb_error) bit errors are applied to the delivered words; sb_cut
// replaces the transmitted bits by idle (0). Before the bit buffer the model follows the packets
// of each module's transmitted bytes: it counts them, applies packet errors (a bad CRC or an
// unknown code with a good CRC, add_sb_pkt_error, sb_class_err_kind; a bad CRC by code,
// add_sb_code_error), counts the TRAIN packets per code, records the last LM_PARAM_REQ, and
// inserts injected bytes between packets (inject_sb_bytes, inject_sb_burst). The two sideband
// clocks should have equal periods; an elastic buffer under- or overflow (unequal periods)
// re-centres the buffer and is counted in sb_slips. Knobs: dnb_tb_afe_if.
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

  // Packet follower per module, on the transmitted bytes (chapter "Sideband controller"): hunt
  // for SB_SOP0 then SB_SOP1, then the body (8 header bytes, 8 data bytes when has_data, 2 CRC
  // bytes), during which pkt_pos counts the body bytes.
  localparam logic [7:0] SOP0 = 8'h5A;
  localparam logic [7:0] SOP1 = 8'hC3;
  localparam int CLASS_TRAIN = 0;
  localparam int CLASS_LINKMGMT = 1;
  localparam logic [7:0] LM_PARAM_REQ = 8'h01;
  localparam int IDLE_RUN_SAFE = 24;  // idle bytes after which no packet is in progress
  typedef enum int {
    PK_HUNT,
    PK_SOP1,
    PK_BODY
  } pk_state_e;
  pk_state_e pk_state[RX_NM];
  int pkt_pos[RX_NM];
  int pkt_len[RX_NM];
  int pkt_kind[RX_NM];
  int pkt_class[RX_NM];
  logic [15:0] pkt_crc[RX_NM];
  logic [7:0] pkt_bytes[RX_NM][20];
  // Injection per module: bytes of the die held back while injected bytes go out.
  logic [7:0] held[RX_NM][$];
  bit inj_active[RX_NM];
  logic [7:0] inj_q[RX_NM][$];  // injected bytes still to send
  int idle_out_run[RX_NM];

  // CRC-16 of the chapter: polynomial 0x1021, initial value 0xFFFF, bytes most significant bit
  // first, no final XOR.
  function automatic logic [15:0] crc16_byte(logic [15:0] crc, logic [7:0] b);
    logic [15:0] c;
    c = crc;
    for (int i = 7; i >= 0; i--) begin
      if (c[15] ^ b[i]) c = (c << 1) ^ 16'h1021;
      else c = c << 1;
    end
    return c;
  endfunction

  // The kind of packet error for the packet of class cls starting now on module m.
  function automatic int pkt_error_kind(int m, int cls);
    int kind;
    kind = knobs.sb_class_err_kind[cls];
    for (int k = 0; k < knobs.MAX_SB_PKT_ERRORS; k++) begin
      if (knobs.sb_pkt_err_armed[k] && knobs.sb_pkt_err_module[k] == m && knobs.sb_pkt_err_class[
          k] == cls && knobs.sb_pkt_err_index[k] <= knobs.sb_class_pkts[m][cls]) begin
        if (knobs.sb_pkt_err_index[k] == knobs.sb_class_pkts[m][cls])
          kind = knobs.sb_pkt_err_kind[k];
        knobs.sb_pkt_err_armed[k] = 1'b0;
      end
    end
    return kind;
  endfunction

  // The kind of packet error by code for the packet of class cls and code code on module m, whose
  // code is known from its second header byte on: SB_PKT_CRC for the entry whose skip count has
  // run out (the entry disarms), else SB_PKT_NONE; every matching entry counts the packet.
  function automatic int code_error_kind(int m, int cls, logic [7:0] code);
    int kind;
    kind = knobs.SB_PKT_NONE;
    for (int k = 0; k < knobs.MAX_SB_PKT_ERRORS; k++) begin
      if (knobs.sb_code_err_armed[k] && knobs.sb_code_err_module[k] == m &&
          knobs.sb_code_err_class[k] == cls && knobs.sb_code_err_code[k] == code) begin
        if (knobs.sb_code_err_skip[k] == 0) begin
          if (kind == knobs.SB_PKT_NONE) begin
            kind = knobs.SB_PKT_CRC;
            knobs.sb_code_err_armed[k] = 1'b0;
          end
        end else begin
          knobs.sb_code_err_skip[k]--;
        end
      end
    end
    return kind;
  endfunction

  // One transmitted byte of module m through the packet follower: returns the byte to send.
  function automatic logic [7:0] follow(int m, logic [7:0] b_in);
    logic [7:0] b;
    b = b_in;
    case (pk_state[m])
      PK_HUNT: if (b == SOP0) pk_state[m] = PK_SOP1;
      PK_SOP1: begin
        if (b == SOP1) begin
          pk_state[m] = PK_BODY;
          pkt_pos[m] = 0;
          pkt_crc[m] = 16'hFFFF;
          pkt_bytes[m][0] = SOP0;
          pkt_bytes[m][1] = SOP1;
        end else if (b != SOP0) begin
          pk_state[m] = PK_HUNT;
        end
      end
      PK_BODY: begin
        int p;
        p = pkt_pos[m];
        pkt_bytes[m][p+2] = b;
        if (p == 0) begin
          pkt_class[m] = int'(b[1:0]);
          pkt_len[m]   = b[2] ? 18 : 10;
          pkt_kind[m]  = pkt_error_kind(m, pkt_class[m]);
          knobs.sb_class_pkts[m][pkt_class[m]]++;
          if (pkt_kind[m] == knobs.SB_PKT_UNKNOWN) b[7:4] = knobs.SB_UNKNOWN_CODE[3:0];
        end else if (p == 1 && pkt_kind[m] == knobs.SB_PKT_UNKNOWN) begin
          b[3:0] = knobs.SB_UNKNOWN_CODE[7:4];
        end
        if (p == 1 && pkt_kind[m] == knobs.SB_PKT_NONE) begin
          pkt_kind[m] = code_error_kind(m, pkt_class[m], {b[3:0], pkt_bytes[m][2][7:4]});
        end
        if (p == 1 && pkt_kind[m] != knobs.SB_PKT_NONE) begin
          if (knobs.sb_pkt_errors[pkt_kind[m]] == 0) begin
            knobs.sb_first_err_hdr[pkt_kind[m]] = {
              b,
              (pkt_kind[m] == knobs.SB_PKT_UNKNOWN) ?
                  {knobs.SB_UNKNOWN_CODE[3:0], pkt_bytes[m][2][3:0]} : pkt_bytes[m][2]
            };
          end
          knobs.sb_pkt_errors[pkt_kind[m]]++;
        end
        if (p == 2 && pkt_class[m] < 2) begin
          knobs.sb_last_attempt[m] = {b[3:0], pkt_bytes[m][3][7:4]};
        end
        if (p < pkt_len[m] - 2) begin
          pkt_crc[m] = crc16_byte(pkt_crc[m], b);
        end else if (pkt_kind[m] == knobs.SB_PKT_UNKNOWN) begin
          b = (p == pkt_len[m] - 2) ? pkt_crc[m][15:8] : pkt_crc[m][7:0];
        end else if (pkt_kind[m] == knobs.SB_PKT_CRC && p == pkt_len[m] - 1) begin
          b[0] = ~b[0];
        end
        pkt_pos[m] = p + 1;
        if (pkt_pos[m] == pkt_len[m]) begin
          logic [7:0] code;
          pk_state[m] = PK_HUNT;
          code = {pkt_bytes[m][3][3:0], pkt_bytes[m][2][7:4]};
          if (pkt_class[m] == CLASS_TRAIN) knobs.sb_train_code_pkts[m][code]++;
          if (pkt_class[m] == CLASS_LINKMGMT) begin
            knobs.sb_lm_code_pkts[m][code[3:0]]++;
            if (code == LM_PARAM_REQ && pkt_len[m] == 18) begin
              for (int i = 0; i < 20; i++) knobs.sb_param_req_bytes[m][i] = pkt_bytes[m][i];
              knobs.sb_param_req_seen[m] = 1'b1;
            end
          end
        end
      end
      default: pk_state[m] = PK_HUNT;
    endcase
    return b;
  endfunction

  // Injection on module m: the byte to send in place of the die's byte b (already followed).
  function automatic logic [7:0] inject(int m, logic [7:0] b);
    logic [7:0] out;
    bit all_idle;
    if (!inj_active[m] && (knobs.sb_inject_req || knobs.sb_inject_burst_req) &&
        knobs.sb_inject_module == m && held[m].size() == 0 && pk_state[m] == PK_HUNT &&
        b == 8'h00 && idle_out_run[m] >= 2) begin
      inj_q[m].delete();
      if (knobs.sb_inject_req) begin
        for (int i = 0; i < knobs.sb_inject_len; i++) inj_q[m].push_back(knobs.sb_inject_bytes[i]);
        knobs.sb_inject_req = 1'b0;
      end else begin
        for (int i = 0; i < knobs.sb_inject_burst_len; i++) begin
          inj_q[m].push_back(knobs.sb_inject_burst[i]);
        end
        knobs.sb_inject_burst_req = 1'b0;
      end
      inj_active[m] = inj_q[m].size() != 0;
    end
    if (inj_active[m]) begin
      held[m].push_back(b);
      out = inj_q[m].pop_front();
      if (inj_q[m].size() == 0) begin
        inj_active[m] = 1'b0;
        knobs.sb_injected++;
      end
    end else if (held[m].size() != 0) begin
      // Give the delay back only where no packet can be in progress: a long run of idle bytes
      // sent and idle bytes held.
      all_idle = 1'b1;
      for (int i = 0; i < held[m].size(); i++) if (held[m][i] != 8'h00) all_idle = 1'b0;
      if (!(b == 8'h00 && all_idle && idle_out_run[m] >= IDLE_RUN_SAFE)) held[m].push_back(b);
      out = held[m].pop_front();
    end else begin
      out = b;
    end
    idle_out_run[m] = (out == 8'h00) ? idle_out_run[m] + 1 : 0;
    return out;
  endfunction

  initial begin
    for (int m = 0; m < RX_NM; m++) begin
      wr_bit[m] = 0;
      rd_bit[m] = 0;
      primed[m] = 1'b0;
      for (int i = 0; i < BUF_BITS; i++) bits[m][i] = 1'b0;
      pk_state[m] = PK_HUNT;
      pkt_pos[m] = 0;
      pkt_len[m] = 10;
      pkt_kind[m] = 0;
      pkt_class[m] = 0;
      pkt_crc[m] = 16'hFFFF;
      inj_active[m] = 1'b0;
      idle_out_run[m] = 0;
    end
    afe_sb_rx_data = '0;
  end

  // Serializer: one word per transmit sideband clock.
  always @(posedge tx_clk) begin
    for (int m = 0; m < RX_NM; m++) begin
      logic [SBW-1:0] word;
      word = (m < TX_NM && !knobs.sb_cut[m]) ? afe_sb_tx_data[m*SBW+:SBW] : '0;
      word = inject(m, follow(m, word));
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
