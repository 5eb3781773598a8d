../../rtl/eu_pkg.sv
../../rtl/eu_csr_if.sv
../../rtl/eu_tap_rd_if.sv
../../rtl/eu_sts_rd_if.sv
../../rtl/eu_reg_bus_if.sv
../../rtl/eu_round_if.sv
../../rtl/eu_regs_pkg.sv
../../rtl/eu_regs_apb_if.sv
../../rtl/eu_regs_cfg.sv
../../rtl/eu_regs_ctrl.sv
../../rtl/eu_regs_status.sv
../../rtl/eu_regs_tap.sv
../../rtl/eu_regs_range.sv
../../rtl/eu_regs.sv
