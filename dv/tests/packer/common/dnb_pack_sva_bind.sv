// dnb_pack_sva_bind: binds the packer checker into every dnb_flit_packer of the packer's unit
// benches, where both ends have the same data width (narrow_log2 0). The two-die bench binds it
// at dnb_d2d_top instead (dv/assertions/dnb_tb_bind.sv), with the link's ratio. lp_valid is the
// packer's own valid register (what the packer offers).
bind dnb_flit_packer dnb_flit_packer_sva #(
    .CFG(CFG)
) u_dnb_flit_packer_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .run        (run),
    .is_f256    (is_f256),
    .is_fec     (is_fec),
    .is_f68     (is_f68),
    .narrow_log2('0),
    .msg_valid  (msg_valid),
    .msg_ready  (msg_ready),
    .msg_len    (msg_len),
    .msg_data   (in_units),
    .take       (take),
    .dual       (dual),
    .sel0       (sel0),
    .sel1       (sel1),
    .head_fa    (head_fa),
    .tail_fa    (tail_fa),
    .tail_off   (u_place.off_q),
    .cut        (u_buffer.cut),
    .close_now  (close_now),
    .lp_valid   (u_buffer.lp_valid_q),
    .lp_data    (lp_data),
    .lp_proto_id(fdi.lp_proto_id),
    .lp_stack_id(fdi.lp_stack_id),
    .pl_trdy    (fdi.pl_trdy)
);
