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
MUTANT_SUITES ?= cfg fe sched seq phy_if pbuf dmover axi_master rrm bch_enc bch_dec stream

.PHONY: all lint elab test test-long planted model mutants synth pnr clean

all: lint test elab

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	bash scripts/lint.sh $($*_F) $($*_TOP) $(BUILD)/lint/$*

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	bash scripts/elab.sh $($*_F) $($*_TOP) $(BUILD)/elab/$* $($*_UNITS)

test:
	python3 scripts/run_suites.py --build $(BUILD)/test --jobs $(JOBS)

# long seeds and long measurements, outside CI
test-long:
	python3 scripts/run_suites.py --list dv/suites_long.txt --build $(BUILD)/test-long --jobs $(JOBS)

# deliberate test bugs, each applied to a copy, must fail their test, outside CI
planted:
	python3 scripts/planted.py --build $(BUILD)/planted

model:
	bash model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_SUITES)

# ASAP7 synthesis unit by unit, then the top timed with every unit netlist
synth: synth-ring

synth-%:
	bash syn/syn_top.sh $(BUILD)/synth/$* $($*_F) $($*_TOP)

# OpenROAD flow on every unit of syn/pnr/units.txt, or on UNIT alone, outside CI
pnr:
	bash syn/pnr/run.sh $(BUILD)/pnr $(UNIT)

print-%:
	@echo $($*)
