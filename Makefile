BUILD ?= build
JOBS ?= 4

# shipped builds, the stream build once its file list exists
ring_F := rtl/pnf_ring.f
ring_TOP := pnf_ring_top
ring_UNITS := syn/elab_units.txt
stream_F := rtl/pnf_stream.f
stream_TOP := pnf_stream_top
stream_UNITS := syn/elab_units_stream.txt
BUILDS ?= ring $(if $(wildcard $(stream_F)),stream)

# suites whose units pass their own tests, so their mutants run in CI
MUTANT_SUITES ?= cfg fe sched seq phy_if pbuf dmover axi_master rrm bch_enc bch_dec stream ldpc_enc ldpc_dec \
  ldpc_pool ldpc_soft

.PHONY: all lint lint-format format elab test test-long coverage coverage-report planted model formal formal-long mutants synth gls pnr clean

all: lint test elab

lint: lint-format $(addprefix lint-,$(BUILDS))

lint-format:
	bash scripts/lint.sh --format

# rewrites every rtl file in place with the flags that make lint checks
format:
	find rtl -name '*.sv' -exec verible-verilog-format --flagfile=scripts/verible_format.flags --inplace {} +

lint-%:
	bash scripts/lint.sh $($*_F) $($*_TOP) $(BUILD)/lint/$*

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	bash scripts/elab.sh $($*_F) $($*_TOP) $(BUILD)/elab/$* $($*_UNITS)

test:
	python3 scripts/run_suites.py --build $(BUILD)/test --jobs $(JOBS) $(if $(filter 1,$(COVERAGE)),--coverage)

# the suites of make test (or SUITES) built and run with coverage, then the report even when a
# test failed
coverage:
	python3 scripts/run_suites.py --build $(BUILD)/test --jobs $(JOBS) --coverage $(if $(SUITES),--only $(SUITES)); \
	status=$$?; python3 scripts/coverage.py $(BUILD)/test $(if $(SUITES),--only $(SUITES)) && exit $$status

# the report alone, on the coverage files of the last make coverage or make test COVERAGE=1
coverage-report:
	python3 scripts/coverage.py $(BUILD)/test $(if $(SUITES),--only $(SUITES))

# long seeds and long measurements, outside CI
test-long:
	python3 scripts/run_suites.py --list dv/suites_long.txt --build $(BUILD)/test-long --jobs $(JOBS)

# deliberate test bugs, each applied to a copy, must fail their test, outside CI
planted:
	python3 scripts/planted.py --build $(BUILD)/planted

model:
	bash model/run.sh $(BUILD)/model

# scheduler and configuration epochs, proved at small sizes
formal:
	bash dv/formal/run.sh $(BUILD)/formal

# the widened scheduler check past the end of a restore, kept out of CI for its time
formal-long:
	FORMAL_TASKS="sched_wide:deep" bash dv/formal/run.sh $(BUILD)/formal_long

clean:
	rm -rf $(BUILD)

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_SUITES)

# ASAP7 synthesis unit by unit, then the top timed with every unit netlist
synth: synth-ring

synth-%:
	bash syn/syn_top.sh $(BUILD)/synth/$* $($*_F) $($*_TOP)

# GLS_ARGS=--reuse keeps the netlists of an earlier run; the top-level runs of GLS_TOP_RUNS follow,
# or with GLS_TOP_UNITS set one run of those units of the GLS_TOP_BUILD build with GLS_TESTS (smoke or
# stream_main_path by default)
GLS_TOP_RUNS ?= syn/gls/top_runs.txt
GLS_TOP_UNITS ?=
GLS_TOP_BUILD ?= ring
GLS_TESTS ?=

# every unit netlist simulated from X through reset, then top-level tests with netlists, outside CI
gls:
	python3 scripts/gls.py --build $(BUILD)/gls $(GLS_ARGS); status=$$?; \
	python3 scripts/gls.py --build $(BUILD)/gls --reuse \
	  $(if $(GLS_TOP_UNITS),--top-build $(GLS_TOP_BUILD) --top $(GLS_TOP_UNITS) $(if $(GLS_TESTS),--tests $(GLS_TESTS)),--runs $(GLS_TOP_RUNS)) \
	  && exit $$status

# OpenROAD flow on every unit of syn/pnr/units.txt, or on UNIT alone, PNR_JOBS units side by side,
# outside CI
PNR_JOBS ?= 1
pnr:
	PNR_JOBS=$(PNR_JOBS) bash syn/pnr/run.sh $(BUILD)/pnr $(UNIT)

print-%:
	@echo $($*)
