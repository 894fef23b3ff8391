# ============================================================================
# Makefile : lint, elaboration, tests and measurements
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD   ?= build
TOP     := elh_top
FILES   := rtl/elh.f
WAIVERS := syn/lint_waivers.vlt

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------

PRESETS := mid full formal
REDUCED := no_nonmin no_sleep no_counters
BUILDS  := $(PRESETS) $(REDUCED)

defines_mid         :=
defines_full        := ELH_PRESET_FULL
defines_formal      := ELH_PRESET_FORMAL
defines_no_nonmin   := ELH_NO_NONMIN
defines_no_sleep    := ELH_NO_SLEEP
defines_no_counters := ELH_NO_COUNTERS

# A build name outside BUILDS has no defines and would quietly lint the mid
# preset, so it is refused.
check_build = $(if $(filter $(1),$(BUILDS)),,$(error unknown build '$(1)'))

.PHONY: all lint lint-format elab test measure mutants model clean

all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: $(BUILDS:%=lint-verilator-%) $(BUILDS:%=lint-slang-%) lint-format

lint-verilator-%:
	$(call check_build,$*)
	@echo "lint verilator $*"
	verilator --lint-only -Wall $(WAIVERS) -f $(FILES) --top-module $(TOP) \
	  $(addprefix +define+,$(defines_$*))

lint-slang-%:
	$(call check_build,$*)
	@echo "lint slang $*"
	slang -q -Werror -f $(FILES) --top $(TOP) $(addprefix -D,$(defines_$*))

lint-format:
	@echo "lint format"
	@files=$$(find rtl dv -name '*.sv' -o -name '*.svh' | sort); \
	  test -n "$$files"; \
	  status=0; \
	  for file in $$files; do verible-verilog-format --verify "$$file" || status=1; done; \
	  exit $$status

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

# Yosys flattens the design and checks loops, drivers and latches. read_slang
# ties a never-assigned signal to x without a warning, so slang runs once more
# with its driver analysis to catch those.
elab: $(PRESETS:%=elab-%)

elab-%:
	$(call check_build,$*)
	@echo "elab $*"
	mkdir -p $(BUILD)/elab
	slang -q -DSYNTHESIS $(addprefix -D,$(defines_$*)) -f $(FILES) --top $(TOP) \
	  -Werror=unassigned-variable -Werror=undriven-net -Werror=undriven-port
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log \
	  -p 'read_slang -DSYNTHESIS $(addprefix -D,$(defines_$*)) -f $(FILES) --top $(TOP)' \
	  -p 'script syn/elab.ys'

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

test:
	dv/run_tests.sh --build $(BUILD)/test

# PRESET=mid runs the same measurements on the mid preset
PRESET ?= full
measure_defines_full := --define ELH_PRESET_FULL
measure_defines_mid  :=

measure:
	$(if $(filter $(PRESET),full mid),,$(error unknown preset '$(PRESET)'))
	dv/run_tests.sh --build $(BUILD)/measure $(measure_defines_$(PRESET)) \
	  --list tests_full.txt --figures dv/top

mutants:
	dv/mutants/run.sh --build $(BUILD)/mutants

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------

# Each Murphi model under dv/model is checked with a five-minute limit.
model:
	mkdir -p $(BUILD)/model
	for file in dv/model/*.m; do \
	  name=$$(basename $$file .m); \
	  echo "model $$name"; \
	  rumur --threads 2 --output $(BUILD)/model/$$name.c $$file; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$name | tee $(BUILD)/model/$$name.log | sed -n '/^Status/,$$p'; \
	done

clean:
	rm -rf $(BUILD)
