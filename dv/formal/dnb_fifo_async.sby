# Proof of dnb_fifo_async (harness dnb_fifo_async_formal.sv): two free clocks (multiclock), DEPTH
# 4 and 2 synchronizer stages as shipped in RF-control's bridge crossings and the sideband
# transmit queues, 4-bit words.
[options]
mode prove
multiclock on
depth 8

[engines]
smtbmc yices

[script]
read_slang dnb_clk_gate.sv --top dnb_fifo_async_formal dnb_cdc_sync.sv dnb_fifo_async.sv dnb_fifo_async_formal.sv
prep -top dnb_fifo_async_formal

[files]
../../rtl/common/dnb_clk_gate.sv
../../rtl/common/dnb_cdc_sync.sv
../../rtl/common/dnb_fifo_async.sv
dnb_fifo_async_formal.sv
