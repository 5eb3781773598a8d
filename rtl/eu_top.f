eu_pkg.sv
eu_stream_if.sv
eu_front_ctrl_if.sv
eu_frame_if.sv
eu_acq_if.sv
eu_cir_if.sv
eu_fp_res_if.sv
eu_rx_time_if.sv
eu_tx_if.sv
eu_tap_rd_if.sv
eu_csr_if.sv
eu_sync.sv
eu_ram_1r1w.sv
eu_ram_sp.sv
eu_top.sv
