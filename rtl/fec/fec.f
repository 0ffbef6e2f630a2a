rtl/fec/dnb_fec_pkg.sv
rtl/fec/dnb_fec_enc.sv
rtl/fec/dnb_fec_dec.sv
