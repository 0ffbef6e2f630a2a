# Proof of dnb_skid_buffer (harness dnb_skid_buffer_formal.sv); 4-bit words (the cell's control
# does not depend on the width).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top dnb_skid_buffer_formal dnb_skid_buffer.sv dnb_skid_buffer_formal.sv
prep -top dnb_skid_buffer_formal

[files]
../../rtl/common/dnb_skid_buffer.sv
dnb_skid_buffer_formal.sv
