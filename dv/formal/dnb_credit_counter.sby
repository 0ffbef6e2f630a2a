# Proof of dnb_credit_counter (harness dnb_credit_counter_formal.sv): WIDTH 8 and MAX_CONSUME 1
# are the shipped use (the transmit bridge's pools); MAX_CONSUME 2, the cell's default, takes a
# consume input with an out-of-range code (3) that the caller never drives.
[tasks]
c1
c2

[options]
mode prove

[engines]
smtbmc yices

[script]
c1: read_slang -G MAX_CONSUME=1 --top dnb_credit_counter_formal dnb_credit_counter.sv dnb_credit_counter_formal.sv
c2: read_slang -G MAX_CONSUME=2 --top dnb_credit_counter_formal dnb_credit_counter.sv dnb_credit_counter_formal.sv
prep -top dnb_credit_counter_formal

[files]
../../rtl/common/dnb_credit_counter.sv
dnb_credit_counter_formal.sv
