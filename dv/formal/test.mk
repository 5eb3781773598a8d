FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal-range
SWEEPS += formal-range

formal-range:
	python3 dv/check_cases.py --list doc/known_issues.tsv --test formal-range \
	  --run "dv/formal/prove.sh $(FORMAL_BUILD) div_small div_product div_full"
