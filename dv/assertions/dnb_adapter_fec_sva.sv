// dnb_adapter_fec_sva: bound checker of the F256 flit with FEC on the transmit RDI of dnb_adapter.
//
// Checks, from the chapter "Flit and message formats", section "F256 with FEC", with the
// reference model dnb_fec_ref_pkg and a bit-serial CRC-32C written here from the section "CRC":
// every RDI word the adapter transfers (lp_valid and pl_trdy) while the link runs F256 with FEC
// (fec) holds the CRC-32C of bytes 0..243 in bytes 244..247 (crc[31:24] in byte 244) and the FEC
// parity of the four codewords in bytes 248..255. The words checked and the mismatches are
// counted in dnb_adapter_fec_sva_pkg (wire_checked, wire_errors) for the tests; a mismatch is
// an $error.
// Only configurations with F256 carry the check (one flit per RDI word: Baseband-DFE).
// Attached to every dnb_adapter by the bind at the end of this file.
module dnb_adapter_fec_sva #(
    parameter dnb_pkg::cfg_t CFG = dnb_pkg::CFG_BASEBAND_DFE,
    localparam int RDI_W = dnb_pkg::rdi_bytes(CFG) * 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fec,
    input dnb_pkg::flit_fmt_e             flit_fmt,
    input logic                           lp_valid,
    input logic                           pl_trdy,
    input logic               [RDI_W-1:0] lp_data
);

  import dnb_fec_ref_pkg::*;

  localparam bit CHECKED = ((CFG.formats & dnb_pkg::FMT_MASK_F256) != 0) && (RDI_W == 2048);
  localparam logic [31:0] POLY = 32'h1EDC_6F41;

  function automatic logic [31:0] crc_bytes(flit_b_t f, int n);
    logic [31:0] crc;
    logic        fb;
    crc = 32'hFFFF_FFFF;
    for (int k = 0; k < n; k++) begin
      for (int j = 7; j >= 0; j--) begin
        fb  = crc[31] ^ f[k][j];
        crc = (crc << 1) ^ (fb ? POLY : 32'h0);
      end
    end
    return crc;
  endfunction

  if (CHECKED) begin : g_check
    always @(posedge clk) begin
      flit_b_t        f;
      flit_b_t        e;
      logic    [31:0] crc;
      if (rst_n === 1'b1 && fec === 1'b1 && flit_fmt == dnb_pkg::FMT_F256 && lp_valid === 1'b1 &&
          pl_trdy === 1'b1) begin
        f   = flit_b_t'(lp_data);
        e   = dnb_fec_ref::encode(f);
        crc = crc_bytes(f, 244);
        dnb_adapter_fec_sva_pkg::wire_checked++;
        if ({f[244], f[245], f[246], f[247]} !== crc || f[255:248] !== e[255:248]) begin
          dnb_adapter_fec_sva_pkg::wire_errors++;
          $error(
              "dnb_adapter_fec_sva: %m: flit with CRC %08h (expected %08h), parity %016h (%016h)",
              {f[244], f[245], f[246], f[247]}, crc, f[255:248], e[255:248]);
        end
      end
    end
  end

endmodule

bind dnb_adapter dnb_adapter_fec_sva #(
    .CFG(CFG)
) u_dnb_adapter_fec_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .fec     (fec),
    .flit_fmt(flit_fmt),
    .lp_valid(rdi.lp_valid),
    .pl_trdy (rdi.pl_trdy),
    .lp_data (rdi.lp_data)
);
