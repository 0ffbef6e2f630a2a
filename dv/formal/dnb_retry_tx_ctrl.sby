# Proof of the retry buffer's pointer logic in dnb_retry_tx_ctrl (harness
# dnb_retry_tx_ctrl_formal.sv): RF-control (16-flit buffer) and Baseband-DFE (64 flits), the two
# shipped configurations, 8-bit sequence numbers.
[tasks]
rfctl
bbdfe

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
rfctl: read_slang -G CFG_SEL=1 --top dnb_retry_tx_ctrl_formal dnb_pkg.sv dnb_reg_pkg.sv dnb_retry_pkg.sv dnb_retry_tx_ctrl.sv dnb_retry_tx_ctrl_formal.sv
bbdfe: read_slang -G CFG_SEL=0 --top dnb_retry_tx_ctrl_formal dnb_pkg.sv dnb_reg_pkg.sv dnb_retry_pkg.sv dnb_retry_tx_ctrl.sv dnb_retry_tx_ctrl_formal.sv
prep -top dnb_retry_tx_ctrl_formal

[files]
../../rtl/pkg/dnb_pkg.sv
../../rtl/pkg/dnb_reg_pkg.sv
../../rtl/retry/dnb_retry_pkg.sv
../../rtl/retry/dnb_retry_tx_ctrl.sv
dnb_retry_tx_ctrl_formal.sv
