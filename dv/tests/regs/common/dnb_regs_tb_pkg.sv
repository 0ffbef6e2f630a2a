// dnb_regs_tb_pkg: unit testbench of the register block dnb_regs over APB. Holds the register
// descriptor of the independent reference model and the classes: log, reference model (from the
// chapter "Register map"), APB4 requester, remote host of the register access bus, the agent that
// plays the units in lclk, and the test. Only the record types of the block's ports are taken
// from dnb_reg_pkg; every address, mask and value is typed from the specification.
package dnb_regs_tb_pkg;

  localparam int NUM_CNT = 32;  // link counters
  localparam bit [31:0] IRQ_ALL = 32'h0000_FFFF;  // every interrupt cause

  // Access type of a register (section "Access types"); a W1C register may hold RO fields.
  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1S,
    ACC_W1C
  } acc_e;

  // One register of the map: writable (RW), command (W1S) or clearable (W1C) bits in mask.
  typedef struct {
    string     name;
    bit [15:0] addr;
    acc_e      acc;
    bit [31:0] rst;
    bit [31:0] mask;
  } reg_desc_t;

  `include "dnb_regs_log.svh"
  `include "dnb_regs_model.svh"
  `include "dnb_regs_apb_master.svh"
  `include "dnb_regs_remote_host.svh"
  `include "dnb_regs_unit_agent.svh"
  `include "dnb_regs_apb_test.svh"

endpackage
