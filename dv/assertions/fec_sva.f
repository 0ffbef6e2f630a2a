dv/assertions/dnb_fec_enc_sva.sv
dv/assertions/dnb_fec_dec_sva.sv
