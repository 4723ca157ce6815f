BUILD ?= build
JOBS ?= 4
RING_F := rtl/pnf_ring.f
RING_TOP := pnf_ring_top

# suites whose units pass their own tests, so their mutants run in CI
MUTANT_SUITES ?= cfg fe sched seq phy_if pbuf dmover axi_master rrm bch_enc bch_dec

.PHONY: all lint test elab model mutants synth clean

all: lint test elab

lint:
	bash scripts/lint.sh $(RING_F) $(RING_TOP) $(BUILD)/lint

elab:
	bash scripts/elab.sh $(RING_F) $(RING_TOP) $(BUILD)/elab

test:
	python3 scripts/run_suites.py --build $(BUILD)/test --jobs $(JOBS)

model:
	bash model/run.sh $(BUILD)/model

clean:
	rm -rf $(BUILD)

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_SUITES)

synth:
	bash syn/syn_top.sh $(BUILD)/synth $(RING_F)
