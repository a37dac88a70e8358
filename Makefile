# Vigevano-VRC build, lint, test and elaboration.

BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
export TMPDIR ?= /tmp
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export COVERAGE ?= 1

BUILDS     := default min
PARAMS_default :=
PARAMS_min := -GRAIL1_EN=0 -GATR_EN=0 -GLIGHT_LOAD_EN=0 -GI2C_EN=0

RTL_F      := rtl/vgv.f
CHECK_F    := dv/check/checkers.f

# Each test fragment appends to TESTS and sets NAME.top, NAME.f, NAME.args
# and NAME.builds (default min unless given). NAME.post is a shell command run
# after the simulation ($$TEST_DIR is the test's directory), and NAME.top = cmd
# runs NAME.f as a shell command instead of a testbench.
TESTS :=
include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all lint test elab coverage clean
all: lint test elab

# LINT
lint:
	@$(foreach b,$(BUILDS),\
	  echo "lint: verilator $(b)" && \
	  $(VERILATOR) --lint-only -Wall -Irtl -f $(RTL_F) rtl/lint.vlt --top-module vgv_top $(PARAMS_$(b)) && \
	  echo "lint: slang $(b)" && \
	  $(SLANG) -q -f $(RTL_F) --top vgv_top $(patsubst -G%,-G %,$(PARAMS_$(b))) && ) true
	@$(foreach top,$(BENCH_TOPS),\
	  echo "lint: slang bench $(top)" && \
	  $(SLANG) -q -Wnone -Irtl -Idv -f $(RTL_F) -f $(CHECK_F) -f $(BENCH_F.$(top)) --top $(top) && ) true
	@echo "lint: slang bench tb_top min"
	@$(SLANG) -q -Wnone -Irtl -Idv -f $(RTL_F) -f $(CHECK_F) -f $(BENCH_F.tb_top) --top tb_top \
	  $(patsubst -G%,-G %,$(PARAMS_min))

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	@$(foreach b,$(BUILDS),\
	  echo "elab: yosys $(b)" && \
	  scripts/elab.sh $(b) "$(PARAMS_$(b))" $(BUILD)/elab && ) true

# TESTS
# Every testbench is built once per build, and all its tests run from that
# binary. The bench builds are listed first, the top bench ahead of the rest,
# so that the longest compile starts at once and the tests fill in behind it.
test_builds = $(or $($(1).builds),$(BUILDS))
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
bench_of = $(if $(filter cmd,$($(1).top)),,$(BUILD)/test/$(2)/bench_$($(1).top)/sim)

BENCH_TOPS := $(sort $(filter-out cmd,$(foreach t,$(TESTS),$($(t).top))))
$(foreach t,$(TESTS),$(if $(filter cmd,$($(t).top)),,$(eval BENCH_F.$($(t).top) ?= $($(t).f))))

TEST_ORDER := $(filter top_%,$(TESTS)) $(filter-out top_%,$(TESTS))
TEST_RUNS  := $(foreach t,$(TEST_ORDER),$(foreach b,$(call test_builds,$(t)),$(BUILD)/test/$(b)/$(t).result))
BENCH_BINS := $(call uniq,$(foreach t,$(TEST_ORDER),$(foreach b,$(call test_builds,$(t)),$(call bench_of,$(t),$(b)))))

define bench_rule
$(BUILD)/test/$(1)/bench_$(2)/sim: FORCE
	+@scripts/build_bench.sh $(2) $$(BENCH_F.$(2)) "$$(PARAMS_$(1))" $(BUILD)/test/$(1)/bench_$(2)
endef
$(foreach b,$(BUILDS),$(foreach top,$(BENCH_TOPS),$(eval $(call bench_rule,$(b),$(top)))))

define result_rule
$(BUILD)/test/$(2)/$(1).result: $(call bench_of,$(1),$(2)) FORCE
	-@scripts/run_test.sh $(2)/$(1) '$$($(1).top)' '$$($(1).f)' '$$($(1).args)' '$$($(1).post)' $(BUILD)/test
endef
$(foreach t,$(TESTS),$(foreach b,$(call test_builds,$(t)),$(eval $(call result_rule,$(t),$(b)))))

test:
	@$(MAKE) --no-print-directory -j $(JOBS) $(BENCH_BINS) $(TEST_RUNS)
	@scripts/summary.sh $(TEST_RUNS)

# COVERAGE: the counts that the last test run left, merged per build and
# over both builds
SIM_RUNS := $(foreach t,$(TEST_ORDER),$(if $(filter cmd,$($(t).top)),,\
  $(foreach b,$(call test_builds,$(t)),$(BUILD)/test/$(b)/$(t).result)))
coverage:
	@python3 scripts/coverage.py $(BUILD)/test $(SIM_RUNS)

test-%: FORCE
	@$(MAKE) --no-print-directory -j $(JOBS) $(foreach b,$(call test_builds,$*),$(BUILD)/test/$(b)/$*.result)
	@scripts/summary.sh $(foreach b,$(call test_builds,$*),$(BUILD)/test/$(b)/$*.result)

FORCE:

clean:
	rm -rf $(BUILD)

# FORMAL: SymbiYosys proofs of unit properties (dv/formal), and the check
# that a one-line fault in a copy of each proved module breaks its proof
.PHONY: formal formal-faults
formal:
	python3 scripts/formal.py prove --work $(BUILD)/formal --jobs $(JOBS)

formal-faults:
	python3 scripts/formal.py faults --work $(BUILD)/formal_faults --jobs $(JOBS)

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

# GATE-LEVEL SIMULATION (outside CI): the netlist of make synth in Icarus with
# the platform's cell models, from X and in closed loop with one rail. Icarus
# cannot read the RTL, so the same bench runs on it in Verilator, from a random
# initial state, and both runs must leave the same pin signature.
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST := $(SYN_DIR)/results/$(SYN_BASE)/1_2_yosys.v
GLS_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gls_signature = $$(grep -o 'pin signature [0-9a-f]*' $(GLS_DIR)/$(1).log)
.PHONY: gls gls-rtl
gls: gls-rtl
	@test -f $(GLS_NETLIST) || { echo "gls: no netlist at $(GLS_NETLIST), run make synth"; exit 1; }
	iverilog -g2012 -o $(GLS_DIR)/sim.vvp -s tb_gls dv/tb/vgv_regs_tb_pkg.sv dv/gls/tb_gls.sv \
	  $(GLS_NETLIST) $(GLS_CELLS)
	vvp -n $(GLS_DIR)/sim.vvp $(GLS_ARGS) | tee $(GLS_DIR)/sim.log
	@grep -q "^TEST PASSED" $(GLS_DIR)/sim.log
	@test -n "$(call gls_signature,sim)" && test "$(call gls_signature,sim)" = "$(call gls_signature,rtl)" \
	  || { echo "gls: the netlist and the RTL leave different pin signatures"; exit 1; }

gls-rtl:
	@mkdir -p $(GLS_DIR)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -O1 \
	  --x-initial unique --x-assign unique -Irtl -Idv -f $(RTL_F) -f $(CHECK_F) \
	  dv/tb/vgv_regs_tb_pkg.sv dv/gls/tb_gls.sv --top-module tb_gls -Mdir $(GLS_DIR)/rtl -o sim -j $(JOBS)
	$(GLS_DIR)/rtl/sim +verilator+rand+reset+2 $(GLS_ARGS) | tee $(GLS_DIR)/rtl.log
	@grep -q "^TEST PASSED" $(GLS_DIR)/rtl.log

# LAYOUT (outside CI): the stock OpenROAD flow on ASAP7 for each unit alone,
# from the one config and SDC of syn/, then slack per corner on the routed
# unit and the figures of every unit
PNR_UNITS  ?= dpwm bal phm gate atr tlm prot afe comp ref host
PNR_DIR    := $(abspath $(BUILD)/pnr)
pnr_flow    = $(MAKE) -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  VGV_ROOT=$(CURDIR) VGV_UNIT=vgv_$(1) WORK_HOME=$(PNR_DIR)/$(1) NUM_CORES=$(JOBS)
.PHONY: pnr
pnr: $(addprefix pnr-,$(PNR_UNITS))
	python3 syn/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

pnr-%: FORCE
	@mkdir -p $(PNR_DIR)/$*
	$(call pnr_flow,$*)
	$(call pnr_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners run

# MUTANTS: deliberate one-line faults of the units whose own tests pass,
# each applied to a copy of the tree (dv/mutants/mutants.tsv)
MUTANT_UNITS := host afe ref comp phm dpwm gate atr bal prot tlm

.PHONY: mutants
mutants:
	COVERAGE=0 python3 scripts/mutants.py run --work $(BUILD)/mutants $(MUTANT_UNITS)
