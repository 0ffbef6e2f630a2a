# Proof of dnb_wrr_arb (harness dnb_wrr_arb_formal.sv): N 3 with 8-bit weights is the shipped
# use (the flit packer's request, response and stream classes); N 4 with 3-bit weights a wider
# case with a shorter bound.
[tasks]
n3_w8
n4_w3

[options]
mode prove
n3_w8: depth 4

[engines]
n3_w8: smtbmc yices
n4_w3: abc pdr

[script]
n3_w8: read_slang -G N=3 -G WEIGHT_W=8 --top dnb_wrr_arb_formal dnb_rr_arb.sv dnb_wrr_arb.sv dnb_wrr_arb_formal.sv
n4_w3: read_slang -G N=4 -G WEIGHT_W=3 --top dnb_wrr_arb_formal dnb_rr_arb.sv dnb_wrr_arb.sv dnb_wrr_arb_formal.sv
prep -top dnb_wrr_arb_formal

[files]
../../rtl/common/dnb_rr_arb.sv
../../rtl/common/dnb_wrr_arb.sv
dnb_wrr_arb_formal.sv
