`verilator_config

// Units of eu_top stay classes of their own. An inlined unit would put its code
// in the root's files, and a mutant copy that changes a unit's logic would then
// recompile most of the eu_top model instead of the unit's few files.
no_inline -module "eu_acq"
no_inline -module "eu_acq_corr"
no_inline -module "eu_fp"
no_inline -module "eu_fp_stream"
no_inline -module "eu_loop"
no_inline -module "eu_pcir"
no_inline -module "eu_regs"
no_inline -module "eu_relay"
no_inline -module "eu_result_fifo"
no_inline -module "eu_round"
no_inline -module "eu_rx_front"
no_inline -module "eu_sfd"
no_inline -module "eu_sts_corr"
no_inline -module "eu_sts_corr_acc"
no_inline -module "eu_sts_gen"
no_inline -module "eu_sts_regs"
no_inline -module "eu_tsr"
no_inline -module "eu_tsr_range"
no_inline -module "eu_tx_seq"
