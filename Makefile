# Vigevano-VRC build, lint, test and elaboration.

BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
export TMPDIR ?= /tmp

BUILDS     := default min
PARAMS_default :=
PARAMS_min := -GRAIL1_EN=0 -GATR_EN=0 -GLIGHT_LOAD_EN=0 -GI2C_EN=0

RTL_F      := rtl/vgv.f
CHECK_F    := dv/check/checkers.f

# Each test fragment appends to TESTS and sets NAME.top, NAME.f, NAME.args
# and NAME.builds (default min unless given). NAME.top = cmd runs NAME.f as a
# shell command (the build directory is in $$TEST_DIR) instead of a testbench.
TESTS :=
include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all lint test elab clean
all: lint test elab

# LINT
lint:
	@for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) rtl/lint.vlt --top-module vgv_top $(PARAMS_$$b) || exit 1; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q -f $(RTL_F) --top vgv_top $(patsubst -G%,-G %,$(PARAMS_$$b)) || exit 1; \
	done

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys $$b"; \
	  scripts/elab.sh $$b "$(PARAMS_$$b)" $(BUILD)/elab || exit 1; \
	done

# TESTS
TEST_RUNS := $(foreach t,$(TESTS),$(foreach b,$(or $($(t).builds),$(BUILDS)),$(BUILD)/test/$(b)/$(t).result))

test:
	@$(MAKE) --no-print-directory -j $(JOBS) $(TEST_RUNS)
	@scripts/summary.sh $(TEST_RUNS)

$(BUILD)/test/%.result: FORCE
	-@scripts/run_test.sh $* "$($(notdir $*).top)" "$($(notdir $*).f)" "$($(notdir $*).args)" "$(PARAMS_$(patsubst %/,%,$(dir $*)))" $(BUILD)/test

test-%: FORCE
	@$(foreach b,$(or $($*.builds),$(BUILDS)),scripts/run_test.sh $(b)/$* "$($*.top)" "$($*.f)" "$($*.args)" "$(PARAMS_$(b))" $(BUILD)/test;) \
	  scripts/summary.sh $(foreach b,$(or $($*.builds),$(BUILDS)),$(BUILD)/test/$(b)/$*.result)

FORCE:

clean:
	rm -rf $(BUILD)

# SYNTHESIS (outside CI): the stock OpenROAD flow on ASAP7, cells per unit,
# then setup timing at the slow corner
SYN_DIR    := $(abspath $(BUILD)/syn)
SYN_BASE   := asap7/vgv_top/base
.PHONY: synth
synth:
	@mkdir -p $(SYN_DIR)
	$(MAKE) -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  VGV_ROOT=$(CURDIR) WORK_HOME=$(SYN_DIR) NUM_CORES=$(JOBS) synth
	python3 syn/unit_cells.py $(SYN_DIR)/reports/$(SYN_BASE)/synth_stat.txt \
	  | tee $(SYN_DIR)/reports/$(SYN_BASE)/unit_cells.txt
	NETLIST=$(SYN_DIR)/results/$(SYN_BASE)/1_2_yosys.v SDC_FILE=syn/constraints.sdc \
	  REPORT_DIR=$(SYN_DIR)/reports/$(SYN_BASE) sta -no_splash -exit syn/timing.tcl

# MUTANTS: deliberate one-line faults of the units whose own tests pass,
# each applied to a copy of the tree (dv/mutants/mutants.tsv)
MUTANT_UNITS := host afe ref phm dpwm gate

.PHONY: mutants
mutants:
	python3 scripts/mutants.py run $(MUTANT_UNITS)
