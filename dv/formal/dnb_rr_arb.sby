# Proof of dnb_rr_arb (harness dnb_rr_arb_formal.sv); N 3 and 2 are the shipped uses
# (transmit bridge message output, sideband receive merge of two modules), N 5 a larger case.
[tasks]
n2
n3
n5

[options]
mode prove

[engines]
abc pdr

[script]
n2: read_slang -G N=2 --top dnb_rr_arb_formal dnb_rr_arb.sv dnb_rr_arb_formal.sv
n3: read_slang -G N=3 --top dnb_rr_arb_formal dnb_rr_arb.sv dnb_rr_arb_formal.sv
n5: read_slang -G N=5 --top dnb_rr_arb_formal dnb_rr_arb.sv dnb_rr_arb_formal.sv
prep -top dnb_rr_arb_formal

[files]
../../rtl/common/dnb_rr_arb.sv
dnb_rr_arb_formal.sv
