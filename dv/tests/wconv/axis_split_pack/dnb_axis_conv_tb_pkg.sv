// dnb_axis_conv_tb_pkg: types and reference models of the stream width-conversion unit test.
//
// The models are written from the chapter "Protocol layer" (sections "AXI4-Stream mapping" and
// "Data-width conversion", rules DW19 and DW20) and the unit chapters' stream sections, byte by
// byte, without reference to the RTL. A transfer is held in the widest layout (1024 bits); the
// test uses the low axi_data_w bits.
package dnb_axis_conv_tb_pkg;

  localparam int MAX_DW = 1024;
  localparam int MAX_SB = MAX_DW / 8;

  // One AXI4-Stream transfer (s_axis, a piece, or m_axis), TID/TDEST/TUSER in the message fields.
  typedef struct packed {
    logic [MAX_DW-1:0] data;
    logic [MAX_SB-1:0] keep;
    logic [MAX_SB-1:0] strb;
    logic              last;
    logic [7:0]        id;
    logic [7:0]        dest;
    logic [31:0]       user;
  } xfer_t;

  `include "dnb_axis_split_model.svh"
  `include "dnb_axis_pack_model.svh"

endpackage
