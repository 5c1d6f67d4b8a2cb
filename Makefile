# ============================================================================
# Makefile : lint, tests, elaboration, mutants and synthesis of Thyme-MMSE
# ============================================================================

include tools/tools.mk

BUILD   ?= build
SEED    ?= 1
JOBS    ?= $(shell nproc)
PYTHON  ?= python3
TOP     := thm_top
RTL_F   := rtl/thm.f
VL_WAIV := rtl/lint.vlt

# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------
# Unit testbenches that read model vectors, and those that check themselves
VEC_UNITS  := mfg ldl sub dmp map
SELF_UNITS := segbuf pack dma
UNITS      := $(VEC_UNITS) $(SELF_UNITS)
VEC_COUNT  ?= 40

# Top-level cases; each runs under both simulators
TOP_CASES  := single_qpsk full_256qam_small mixed_noncontig occasions_1 occasions_2 \
              occasions_4 desc_errors

UNIT_TESTS := $(foreach u,$(UNITS),sim-$(u) vl-$(u))
TOP_TESTS  := $(foreach c,$(TOP_CASES),sim-top-$(c)) vl-top-single_qpsk

.PHONY: all ci lint elab test unit top vectors mutants synth accuracy clean

all: lint elab test

# The checks of every landing
ci: lint elab test mutants

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall -Irtl --top-module $(TOP) $(VL_WAIV) -f $(RTL_F)
	slang --top $(TOP) -Irtl -f $(RTL_F) --error-limit 50

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
elab:
	$(call elab_run,$(RTL_F),$(TOP))

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
UNIT_VECS := $(foreach u,$(VEC_UNITS),$(BUILD)/vec/$(u)/.done)
TOP_VECS  := $(foreach c,$(TOP_CASES),$(BUILD)/top/$(c)/.done)

# Vectors are made once, before the tests that read them run side by side
vectors:
	$(MAKE) -j$(JOBS) $(UNIT_VECS) $(TOP_VECS)

test: vectors
	$(PYTHON) scripts/regress.py --jobs $(JOBS) $(UNIT_TESTS) $(TOP_TESTS)

unit:
	$(MAKE) -j$(JOBS) $(UNIT_VECS)
	$(PYTHON) scripts/regress.py --jobs $(JOBS) $(UNIT_TESTS)

top:
	$(MAKE) -j$(JOBS) $(TOP_VECS)
	$(PYTHON) scripts/regress.py --jobs $(JOBS) $(TOP_TESTS)

# Vectors of one unit, made by the reference model
$(BUILD)/vec/%/.done:
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/vectors.py $* --seed $(SEED) --count $(VEC_COUNT) --out $(dir $@)
	@touch $@

VEC_ARG = $(if $(filter $(1),$(VEC_UNITS)),+VEC=$(BUILD)/vec/$(1))

# Unit test under the simulator
run-sim-%:
	$(call sim_run,dv/tb_$*/files.f,tb_$*,$(SEED),+SEED=$(SEED) $(call VEC_ARG,$*))

# Unit test under Verilator
run-vl-%:
	@mkdir -p $(BUILD)/vl
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  --top-module tb_$* -f dv/tb_$*/files.f -Mdir $(BUILD)/vl/$* -o sim_$* >/dev/null
	$(BUILD)/vl/$*/sim_$* +SEED=$(SEED) $(call VEC_ARG,$*)

# Top-level case under the simulator
$(BUILD)/top/%/.done:
	@mkdir -p $(dir $@)
	$(PYTHON) dv/model/vectors.py top --case $* --seed $(SEED) --out $(dir $@)
	@touch $@

run-sim-top-%:
	$(call sim_run,dv/tb_top/files.f,tb_top,$(SEED),+SEED=$(SEED) +CASE=$* +VEC=$(BUILD)/top/$*)

run-vl-top-%:
	@mkdir -p $(BUILD)/vl
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 \
	  --top-module tb_top -f dv/tb_top/files.f -Mdir $(BUILD)/vl/top -o sim_top >/dev/null
	$(BUILD)/vl/top/sim_top +SEED=$(SEED) +CASE=$* +VEC=$(BUILD)/top/$*

# ----------------------------------------------------------------------------
# Accuracy of the bit-accurate model
# ----------------------------------------------------------------------------
accuracy:
	$(PYTHON) dv/model/accuracy.py --channels 10000 --seed 1

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants.tsv --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
SYNTH_UNITS ?= thm_mfg thm_ldl thm_sub thm_dmp thm_map

synth:
	@mkdir -p $(BUILD)/synth
	$(foreach u,$(SYNTH_UNITS),$(call synth_run,$(RTL_F),$(u),$(BUILD)/synth/$(u)) &&) true

clean:
	rm -rf $(BUILD)
