// dnb_regs_pkg: internal definitions of the register block (dnb_regs).
//
// Holds the layout of the read-word array (one 32-bit word per word address of 0x000 - 0xFFF,
// index = byte address bits 11:2), the write bus from the access pipeline to the register
// groups, the host numbering of the register access bus, the table of the timer registers
// (address, field width, reset and test-length values) and small field helpers. Register
// addresses, fields and reset values themselves are those of dnb_reg_pkg.
package dnb_regs_pkg;

  // ---------------------------------------------------------------------------------------------
  // Read-word array and write bus
  // ---------------------------------------------------------------------------------------------

  localparam int MAP_WORDS = 1024;  // word addresses of 0x000 - 0xFFF
  localparam int WORD_IDX_W = 10;  // byte address bits 11:2
  localparam int WORD_LSB = 2;  // byte address bit of word index bit 0
  localparam int GROUP_WORDS = 64;  // words per first-stage read multiplexer (256 bytes)
  localparam int GROUP_WORD_W = 6;
  localparam int NUM_GROUPS = MAP_WORDS / GROUP_WORDS;
  localparam int GROUP_IDX_W = WORD_IDX_W - GROUP_WORD_W;
  localparam int DATA_W = dnb_pkg::REG_DATA_W;
  localparam int STRB_W = DATA_W / 8;

  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [DATA_W-1:0] word_t;
  typedef word_t [MAP_WORDS-1:0] rd_words_t;

  // One register write, executed in the cycle it is valid (sel.valid). data holds the write data;
  // mask has a 1 on every bit whose byte lane was strobed. A refused access never appears here.
  typedef struct packed {
    logic      valid;
    word_idx_t word;
  } wr_sel_t;

  typedef struct packed {
    wr_sel_t sel;
    word_t   data;
    word_t   mask;
  } reg_wr_t;

  // Hosts of the register access bus, in the order of the round-robin request vector.
  typedef enum logic [0:0] {
    HOST_APB    = 1'b0,  // the APB crossing
    HOST_REMOTE = 1'b1   // the partner's accesses, executed by the sideband controller
  } host_e;

  localparam int NUM_HOSTS = 2;

  localparam int FERR_STATUS_W = 2;  // VALID and MORE

  // Word index of a register byte address.
  function automatic word_idx_t word_of(dnb_reg_pkg::reg_addr_t addr);
    return word_idx_t'(addr >> WORD_LSB);
  endfunction

  // The write of this cycle names the register at byte address addr.
  function automatic logic wr_hit(wr_sel_t sel, dnb_reg_pkg::reg_addr_t addr);
    return sel.valid && (sel.word == word_of(addr));
  endfunction

  // Bit mask of the strobed byte lanes.
  function automatic word_t strb_mask(logic [STRB_W-1:0] strb);
    word_t mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  // New value of an RW register after a write: strobed bytes replaced, reserved bits 0.
  function automatic word_t rw_merge(word_t old, word_t data, word_t mask, word_t field_mask);
    return ((old & ~mask) | (data & mask)) & field_mask;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Timer registers
  // ---------------------------------------------------------------------------------------------

  // Timer register index (order of the register map)
  localparam int TI_SBINIT_TIMEOUT = 0;
  localparam int TI_MBINIT_TIMEOUT = 1;
  localparam int TI_MBTRAIN_TIMEOUT = 2;
  localparam int TI_LINKINIT_TIMEOUT = 3;
  localparam int TI_RESEND_TIMEOUT = 4;
  localparam int TI_RESEND_LIMIT = 5;
  localparam int TI_PLL_RELOCK = 6;
  localparam int TI_COMPARE_LENGTH = 7;
  localparam int TI_ACK_INTERVAL = 8;
  localparam int TI_NAK = 9;
  localparam int TI_REPLAY = 10;
  localparam int TI_ESCALATION_LIMIT = 11;
  localparam int TI_LSM_TIMEOUT = 12;
  localparam int TI_CREDIT_RETURN = 13;
  localparam int TI_CREDIT_THRESHOLD = 14;
  localparam int TI_PARTIAL_FLIT = 15;
  localparam int TI_REMOTE_TIMEOUT = 16;

  localparam int NUM_TIMERS = 17;
  localparam int TIMER_W = dnb_reg_pkg::TIMER_W;
  localparam int LIMIT_W = dnb_reg_pkg::LIMIT_W;

  typedef logic [TIMER_W-1:0] timer_t;
  typedef timer_t [NUM_TIMERS-1:0] timers_t;

  localparam timer_t CYCLES_MASK = '1;  // VALUE in [23:0]
  localparam timer_t COUNT_MASK = timer_t'({LIMIT_W{1'b1}});  // VALUE in [7:0]

  function automatic dnb_reg_pkg::reg_addr_t timer_addr(int idx);
    case (idx)
      TI_SBINIT_TIMEOUT:   return dnb_reg_pkg::ADDR_TMR_SBINIT_TIMEOUT;
      TI_MBINIT_TIMEOUT:   return dnb_reg_pkg::ADDR_TMR_MBINIT_TIMEOUT;
      TI_MBTRAIN_TIMEOUT:  return dnb_reg_pkg::ADDR_TMR_MBTRAIN_TIMEOUT;
      TI_LINKINIT_TIMEOUT: return dnb_reg_pkg::ADDR_TMR_LINKINIT_TIMEOUT;
      TI_RESEND_TIMEOUT:   return dnb_reg_pkg::ADDR_TMR_RESEND_TIMEOUT;
      TI_RESEND_LIMIT:     return dnb_reg_pkg::ADDR_TMR_RESEND_LIMIT;
      TI_PLL_RELOCK:       return dnb_reg_pkg::ADDR_TMR_PLL_RELOCK;
      TI_COMPARE_LENGTH:   return dnb_reg_pkg::ADDR_TMR_COMPARE_LENGTH;
      TI_ACK_INTERVAL:     return dnb_reg_pkg::ADDR_TMR_ACK_INTERVAL;
      TI_NAK:              return dnb_reg_pkg::ADDR_TMR_NAK;
      TI_REPLAY:           return dnb_reg_pkg::ADDR_TMR_REPLAY;
      TI_ESCALATION_LIMIT: return dnb_reg_pkg::ADDR_TMR_ESCALATION_LIMIT;
      TI_LSM_TIMEOUT:      return dnb_reg_pkg::ADDR_TMR_LSM_TIMEOUT;
      TI_CREDIT_RETURN:    return dnb_reg_pkg::ADDR_TMR_CREDIT_RETURN;
      TI_CREDIT_THRESHOLD: return dnb_reg_pkg::ADDR_TMR_CREDIT_THRESHOLD;
      TI_PARTIAL_FLIT:     return dnb_reg_pkg::ADDR_TMR_PARTIAL_FLIT;
      default:             return dnb_reg_pkg::ADDR_TMR_REMOTE_TIMEOUT;
    endcase
  endfunction

  // Field mask of a timer register: counts have an 8-bit field, the others 24 bits.
  function automatic timer_t timer_mask(int idx);
    case (idx)
      TI_RESEND_LIMIT, TI_ESCALATION_LIMIT, TI_CREDIT_THRESHOLD: return COUNT_MASK;
      default: return CYCLES_MASK;
    endcase
  endfunction

  // Register reset value (the full-length value).
  function automatic timer_t timer_reset(int idx);
    case (idx)
      TI_SBINIT_TIMEOUT:   return dnb_reg_pkg::TMR_SBINIT_TIMEOUT_RESET;
      TI_MBINIT_TIMEOUT:   return dnb_reg_pkg::TMR_MBINIT_TIMEOUT_RESET;
      TI_MBTRAIN_TIMEOUT:  return dnb_reg_pkg::TMR_MBTRAIN_TIMEOUT_RESET;
      TI_LINKINIT_TIMEOUT: return dnb_reg_pkg::TMR_LINKINIT_TIMEOUT_RESET;
      TI_RESEND_TIMEOUT:   return dnb_reg_pkg::TMR_RESEND_TIMEOUT_RESET;
      TI_RESEND_LIMIT:     return timer_t'(dnb_reg_pkg::TMR_RESEND_LIMIT_RESET);
      TI_PLL_RELOCK:       return dnb_reg_pkg::TMR_PLL_RELOCK_RESET;
      TI_COMPARE_LENGTH:   return dnb_reg_pkg::TMR_COMPARE_LENGTH_RESET;
      TI_ACK_INTERVAL:     return dnb_reg_pkg::TMR_ACK_INTERVAL_RESET;
      TI_NAK:              return dnb_reg_pkg::TMR_NAK_RESET;
      TI_REPLAY:           return dnb_reg_pkg::TMR_REPLAY_RESET;
      TI_ESCALATION_LIMIT: return timer_t'(dnb_reg_pkg::TMR_ESCALATION_LIMIT_RESET);
      TI_LSM_TIMEOUT:      return dnb_reg_pkg::TMR_LSM_TIMEOUT_RESET;
      TI_CREDIT_RETURN:    return dnb_reg_pkg::TMR_CREDIT_RETURN_RESET;
      TI_CREDIT_THRESHOLD: return timer_t'(dnb_reg_pkg::TMR_CREDIT_THRESHOLD_RESET);
      TI_PARTIAL_FLIT:     return dnb_reg_pkg::TMR_PARTIAL_FLIT_RESET;
      default:             return dnb_reg_pkg::TMR_REMOTE_TIMEOUT_RESET;
    endcase
  endfunction

  // Test-length value, effective while LINK_CTRL.TEST_TIMERS is 1.
  function automatic timer_t timer_test(int idx);
    case (idx)
      TI_SBINIT_TIMEOUT:   return dnb_reg_pkg::TMR_SBINIT_TIMEOUT_TEST;
      TI_MBINIT_TIMEOUT:   return dnb_reg_pkg::TMR_MBINIT_TIMEOUT_TEST;
      TI_MBTRAIN_TIMEOUT:  return dnb_reg_pkg::TMR_MBTRAIN_TIMEOUT_TEST;
      TI_LINKINIT_TIMEOUT: return dnb_reg_pkg::TMR_LINKINIT_TIMEOUT_TEST;
      TI_RESEND_TIMEOUT:   return dnb_reg_pkg::TMR_RESEND_TIMEOUT_TEST;
      TI_RESEND_LIMIT:     return timer_t'(dnb_reg_pkg::TMR_RESEND_LIMIT_TEST);
      TI_PLL_RELOCK:       return dnb_reg_pkg::TMR_PLL_RELOCK_TEST;
      TI_COMPARE_LENGTH:   return dnb_reg_pkg::TMR_COMPARE_LENGTH_TEST;
      TI_ACK_INTERVAL:     return dnb_reg_pkg::TMR_ACK_INTERVAL_TEST;
      TI_NAK:              return dnb_reg_pkg::TMR_NAK_TEST;
      TI_REPLAY:           return dnb_reg_pkg::TMR_REPLAY_TEST;
      TI_ESCALATION_LIMIT: return timer_t'(dnb_reg_pkg::TMR_ESCALATION_LIMIT_TEST);
      TI_LSM_TIMEOUT:      return dnb_reg_pkg::TMR_LSM_TIMEOUT_TEST;
      TI_CREDIT_RETURN:    return dnb_reg_pkg::TMR_CREDIT_RETURN_TEST;
      TI_CREDIT_THRESHOLD: return timer_t'(dnb_reg_pkg::TMR_CREDIT_THRESHOLD_TEST);
      TI_PARTIAL_FLIT:     return dnb_reg_pkg::TMR_PARTIAL_FLIT_TEST;
      default:             return dnb_reg_pkg::TMR_REMOTE_TIMEOUT_TEST;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Elaboration check of the read-word layout against the access decode of dnb_reg_pkg
  // ---------------------------------------------------------------------------------------------

  // Returns 0 when every mapped register of the decode lies inside the read-word array, and
  // every register the array needs is mapped; otherwise the first offending byte address + 1.
  function automatic int map_error(dnb_pkg::cfg_t cfg);
    dnb_reg_pkg::reg_addr_t a;
    for (int w = 0; w < 1024; w++) begin
      a = dnb_reg_pkg::reg_addr_t'(4 * w);
      if (w >= MAP_WORDS && dnb_reg_pkg::reg_access(cfg, a) != dnb_reg_pkg::ACC_NONE) begin
        return 4 * w + 1;
      end
    end
    for (int i = 0; i < NUM_TIMERS; i++) begin
      if (dnb_reg_pkg::reg_access(cfg, timer_addr(i)) != dnb_reg_pkg::ACC_RW) begin
        return int'(timer_addr(i)) + 1;
      end
    end
    return 0;
  endfunction

endpackage
