COVERAGE_BUILD = $(BUILD)/cov
COVERAGE_DATA = $(COVERAGE_BUILD)/coverage.dat
COVERAGE_HOOK := $(CURDIR)/dv/coverage/eu_coverage_hook.cpp
COVERAGE_WRAP := -Wl,--wrap=_ZN13VerilatedSymsD2Ev
# Every Verilated file is compiled on its own and kept small. The mutant
# copies build with the same options, so the object cache serves them every
# file but the few that a fault changes.
COVERAGE_SPLIT := --output-groups 0 --output-split 3000 --output-split-cfuncs 3000
COVERAGE_OPTIONS := --coverage-line --coverage-user dv/coverage/eu_coverage.vlt $(COVERAGE_SPLIT)

# The slowest top-level tests are left out. The figures and every cover point
# but the TX inside an RX frame hold without them. test-tlm takes about 107 s
# of CPU time per seed with the counters in.
COVERAGE_SKIP := test-chain test-offset test-loopback test-twr test-tlm
COVERAGE_TESTS = $(filter-out $(COVERAGE_SKIP),$(TESTS)) coverage-loopback

# The one loopback case that starts a delayed TX inside an RX frame
.PHONY: coverage-loopback
coverage-loopback: build-loopback
	python3 dv/check_cases.py --list doc/known_issues.tsv --test test-loopback --part \
	  --run "timeout 2700 $(LOOPBACK_BIN) --seed 1 --case tx_inside_rx"

# The models of the covered tests, which the mutants reuse
COVERAGE_BUILDS = $(patsubst test-%,build-%,$(filter test-%,$(COVERAGE_TESTS))) build-loopback

# Options of the coverage build, handed to the test makefiles as a sub-make of
# make coverage. They are empty in every other build.
COVERAGE_MAKE_FLAGS = BUILD=$(COVERAGE_BUILD) COVERAGE_VFLAGS="$(COVERAGE_OPTIONS) dv/coverage/eu_top_units.vlt" \
  COVERAGE_LINK="$(COVERAGE_HOOK) $(COVERAGE_WRAP)" \
  COVERAGE_EXE="$(COVERAGE_OPTIONS) $(COVERAGE_HOOK) -LDFLAGS $(COVERAGE_WRAP)"
