// train_mixed: a mixed pair, a Baseband-DFE die A (2 modules of 64 + 4 lanes, 8 GT/s, F256,
// 1024-bit AXI) against an RF-control die B (1 module of 16 + 2 lanes, 4 GT/s, Raw and F68,
// 256-bit AXI), with lane skew toward both dies. The negotiation of chapter "Link training state
// machine" (MBINIT.PARAM) and the format rule of chapter "Die-to-die adapter" give: rate 4 GT/s,
// one module, Lb = 16 lanes, so die A runs its 64-lane module at quarter width (WIDTH 2, 16
// active lanes) and die B at full width, the best common format F68, no reversal, no repair.
// The protocol data widths differ but can be converted (chapter "Protocol layer", section
// "Data-width conversion"), so both dies show LINK_STATUS.WIDTH_MISMATCH = 0 with the link up,
// and every AXI4 write is forwarded, converted on die A: the reference model predicts the pieces
// and the merged responses and the scoreboard checks them for random writes in both directions;
// the test also requires that the model answered none of them locally.
class dnb_train_mixed_test extends dnb_train_test_base;

  virtual function string name();
    return "train_mixed";
  endfunction

  virtual task inject();
    need_pair(dnb_pkg::CFG_BASEBAND_DFE, dnb_pkg::CFG_RF_CONTROL,
              "a Baseband-DFE die A and an RF-control die B");
    if (exp_rate != RATE_GT4 || exp_modules != 1 || expect_lanes() != 16 || exp_width[DIE_A] !=
        WIDTH_QUARTER || exp_width[DIE_B] != WIDTH_FULL || exp_format != FORMAT_F68) begin
      fail("the negotiation rules of the test disagree with the requirements' mixed pair");
    end
  endtask

  virtual task body();
    foreach (die[i]) begin
      expect_field(die[i], REG_LINK_STATUS, LINK_STATUS_WIDTH_MISMATCH, 1, 0,
                   "LINK_STATUS.WIDTH_MISMATCH");
    end
    super.body();
    foreach (die[i]) begin
      if (model.answered_locally[i] != 0 || model.forwarded[i] != model.accepted[i]) begin
        fail($sformatf(
             "die %s: %0d writes accepted, %0d forwarded, %0d answered locally",
             die[i].name,
             model.accepted[i],
             model.forwarded[i],
             model.answered_locally[i]
             ));
      end
    end
  endtask

endclass
