[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang eu_pkg.sv eu_csr_if.sv eu_tap_rd_if.sv eu_sts_rd_if.sv eu_reg_bus_if.sv eu_round_if.sv eu_sts_if.sv eu_regs_pkg.sv eu_regs_apb_if.sv eu_regs_cfg.sv eu_regs_ctrl.sv eu_regs_status.sv eu_regs_tap.sv eu_regs_range.sv eu_regs.sv eu_sts_aes_sbox.sv eu_sts_aes_key.sv eu_sts_aes_round.sv eu_sts_aes.sv eu_sts_gen.sv eu_key_formal.sv --top eu_key_formal
prep -top eu_key_formal
memory_map -rom-only

[files]
rtl/eu_pkg.sv
rtl/eu_csr_if.sv
rtl/eu_tap_rd_if.sv
rtl/eu_sts_rd_if.sv
rtl/eu_reg_bus_if.sv
rtl/eu_round_if.sv
rtl/eu_sts_if.sv
rtl/eu_regs_pkg.sv
rtl/eu_regs_apb_if.sv
rtl/eu_regs_cfg.sv
rtl/eu_regs_ctrl.sv
rtl/eu_regs_status.sv
rtl/eu_regs_tap.sv
rtl/eu_regs_range.sv
rtl/eu_regs.sv
rtl/eu_sts_aes_sbox.sv
rtl/eu_sts_aes_key.sv
rtl/eu_sts_aes_round.sv
rtl/eu_sts_aes.sv
rtl/eu_sts_gen.sv
dv/formal/eu_key_formal.sv
