# Proof of dnb_fifo_sync (harness dnb_fifo_sync_formal.sv), 4-bit words: DEPTH 2 and 8 are
# shipped (the read return's output queue; the RF-control write-tag and write-issue queues),
# DEPTH 5 takes the wrap of a pointer whose range is not a power of 2.
[tasks]
d2
d5
d8

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
d2: read_slang dnb_clk_gate.sv -G DEPTH=2 --top dnb_fifo_sync_formal dnb_fifo_sync.sv dnb_fifo_sync_formal.sv
d5: read_slang dnb_clk_gate.sv -G DEPTH=5 --top dnb_fifo_sync_formal dnb_fifo_sync.sv dnb_fifo_sync_formal.sv
d8: read_slang dnb_clk_gate.sv -G DEPTH=8 --top dnb_fifo_sync_formal dnb_fifo_sync.sv dnb_fifo_sync_formal.sv
prep -top dnb_fifo_sync_formal

[files]
../../rtl/common/dnb_clk_gate.sv
../../rtl/common/dnb_fifo_sync.sv
dnb_fifo_sync_formal.sv
