FORMAL_BUILD := $(BUILD)/formal
FORMAL_TASKS := result_fifo result_fifo_full sts_corr_fifo sts_corr_fifo_full regs_apb key \
  tsr_tx tx_seq_port round_record round_abort div_small

.PHONY: formal formal-range
SWEEPS += formal-range

# Every task must close by k-induction within its time limit
formal:
	python3 dv/check_cases.py --list doc/known_issues.tsv --test formal \
	  --run "FORMAL_TIMEOUT=300 dv/formal/prove.sh $(FORMAL_BUILD) $(FORMAL_TASKS)"

formal-range:
	python3 dv/check_cases.py --list doc/known_issues.tsv --test formal-range \
	  --run "dv/formal/prove.sh $(FORMAL_BUILD) div_small div_product div_full"
