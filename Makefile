# build flow of the cache: lint, elaboration check and tests
# BUILD=large|small|formal selects fl_top's BUILD parameter, SEED the test seed

BUILD ?= large
SEED ?= 1

BUILDS := large small formal
BUILD_NUM_large := 0
BUILD_NUM_small := 1
BUILD_NUM_formal := 2

ifeq ($(filter $(BUILD),$(BUILDS)),)
$(error BUILD must be one of: $(BUILDS))
endif
BUILD_NUM := $(BUILD_NUM_$(BUILD))

include tools/flow.mk
include tools/pnr.mk

TOP := fl_top
RTL_LIST := rtl/fl_rtl.f
MACRO_LIST := rtl/fl_macros.f
CHK_LIST := rtl/fl_chk.f
LINT_WAIVERS := rtl/fl_lint.vlt

OUT := build
OUT_BUILD := $(OUT)/$(BUILD)

# the simulator compiles the testbench of a build once into this folder, and every later run of that build reuses it
SIM_CACHE ?= $(OUT_BUILD)/sim-cache

# verilog-2005 keywords in .v files, systemverilog in the checkers
VERILATOR ?= verilator
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall +1364-2005ext+v --top-module $(TOP)
SLANG ?= slang
SLANG_LINT := $(SLANG) -q -Wextra --top $(TOP)

# unit tests: dv/unit/<unit>/files.f with top module tb_<unit>
UNITS := $(sort $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f)))

# top-level tests: one name per line of dv/tests.list, run as +TEST=<name>
TEST_LIST := dv/tests.list
TB_LIST := dv/tb/files.f
TB_TOP := tb_top
# a name may be followed by the builds it runs in; without them it runs in every build
test_rows = test -f $(TEST_LIST) && sed -e 's/\#.*//' $(TEST_LIST)
TESTS := $(shell $(test_rows) | \
  awk 'NF == 1 {print $$1} NF > 1 {for (i = 2; i <= NF; i++) if ($$i == "$(BUILD)") print $$1}')
# make test-<name> runs a test of the list in any build, also one that make test leaves out there
ALL_TESTS := $(shell $(test_rows) | awk 'NF >= 1 {print $$1}')

# The longest runs of the small build go first, by the times of its coverage runs in the last ci run, so that
# make -j leaves no long run to the end. The large build keeps the list's order, because its longest runs
# are also its largest (up to 8 GB each) and would start side by side.
LONG_TESTS_small := line_collisions scrub_errors maintenance random_config_a random_config_c random_config_b \
  random_config_errors prefetch_stream review_s5 rstate_errors reset_all_work registers_directed review_p3 \
  quota_wait_isolation throttle
TEST_ORDER := $(foreach name,$(LONG_TESTS_$(BUILD)),$(filter $(name),$(TESTS))) \
  $(filter-out $(LONG_TESTS_$(BUILD)),$(TESTS))

UNIT_RESULTS := $(UNITS:%=$(OUT_BUILD)/unit/%.result)
TEST_RESULTS := $(TEST_ORDER:%=$(OUT_BUILD)/test/%.result)

# known issues: "<build|all> <test or unit/name> <reason>" per line; they run and are reported but do not fail the target
KNOWN_LIST := dv/known_issues.list
KNOWN := $(shell test -f $(KNOWN_LIST) && sed -e 's/\#.*//' $(KNOWN_LIST) | awk '$$1 == "$(BUILD)" || $$1 == "all" {print $$2}')

# $(call check_results,PREFIX,RESULTS) sets failed for a result other than PASS whose PREFIX<name> is no known issue
define check_results
failed=0; \
for result in $(2); do \
  name=$(1)$$(basename $$result .result); \
  if [ "$$(cat $$result 2> /dev/null)" = PASS ]; then :; \
  elif echo " $(KNOWN) " | grep -q " $$name "; then echo "known issue: $$name"; \
  else echo "failed: $$name"; failed=1; fi; \
done
endef

.PHONY: pnr-unit pnr-report equiv gls gls-reset
.PHONY: all lint lint-lists elab test tools-check model coverage coverage-build formal formal-deep mutants mutant-proofs synth pnr clean FORCE
.PHONY: $(UNITS:%=unit-%) $(ALL_TESTS:%=test-%) $(TESTS:%=cov-%)

all: lint test elab

# tools that ci runs must be installed; a missing one fails the check
tools-check:
	@for tool in $(CI_COMMANDS) $(VERILATOR) $(SLANG); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# every rtl file must be in a list
lint-lists:
	@missing=0; \
	for file in $(wildcard rtl/*.v rtl/lib/*.v); do \
	  grep -qx "$${file#rtl/}" $(RTL_LIST) || { echo "$$file is not in $(RTL_LIST)"; missing=1; }; \
	done; \
	for file in $(wildcard rtl/chk/*.sv); do \
	  grep -qx "$${file#rtl/}" $(CHK_LIST) || { echo "$$file is not in $(CHK_LIST)"; missing=1; }; \
	done; \
	for file in $(wildcard rtl/macros/*.v); do \
	  grep -qx "$${file#rtl/}" $(MACRO_LIST) || { echo "$$file is not in $(MACRO_LIST)"; missing=1; }; \
	done; \
	exit $$missing

# each build is linted and elaborated as its own target, so make -j runs them side by side
LINT_RESULTS := $(BUILDS:%=$(OUT)/lint/%.result)
ELAB_RESULTS := $(BUILDS:%=$(OUT)/elab/%.result)

$(OUT)/lint/%.result: FORCE
	@mkdir -p $(@D)
	@number=$(BUILD_NUM_$*); result=clean; \
	log=$(@D)/$*-verilator.log; \
	if $(VERILATOR_LINT) -GBUILD=$$number $(LINT_WAIVERS) -F $(RTL_LIST) -F $(CHK_LIST) > $$log 2>&1; then \
	  echo "lint $* verilator: clean"; \
	else \
	  echo "lint $* verilator: $$(grep -c '^%' $$log) messages in $$log"; result=failed; \
	fi; \
	log=$(@D)/$*-slang.log; \
	if $(SLANG_LINT) -G BUILD=$$number -F $(RTL_LIST) -F $(CHK_LIST) > $$log 2>&1 && ! grep -q 'warning:' $$log; then \
	  echo "lint $* slang: clean"; \
	else \
	  echo "lint $* slang: $$(grep -c -E 'warning:|error:' $$log) messages in $$log"; result=failed; \
	fi; \
	echo $$result > $@

$(OUT)/elab/%.result: FORCE
	@mkdir -p $(@D)
	@log=$(@D)/$*.log; \
	if $(call elab_cmd,$(TOP),$(BUILD_NUM_$*),$(RTL_LIST)) > $$log 2>&1 && ! grep -q -E '$(ELAB_FINDING_PATTERN)' $$log; then \
	  echo "elab $*: clean"; echo clean > $@; \
	else \
	  echo "elab $*: $$(grep -c -E '$(ELAB_FINDING_PATTERN)' $$log) findings in $$log"; echo failed > $@; \
	fi

lint: $(LINT_RESULTS)
	@failed=0; \
	$(MAKE) --no-print-directory lint-lists || failed=1; \
	for result in $^; do [ "$$(cat $$result)" = clean ] || failed=1; done; \
	exit $$failed

elab: $(ELAB_RESULTS)
	@failed=0; \
	for result in $^; do [ "$$(cat $$result)" = clean ] || failed=1; done; \
	exit $$failed

# result of one simulation from its exit code rc and its log: exit 0, a TEST PASSED line and no failure line,
# within the wall-clock limit; $(call sim_verdict,LIMIT,FAIL_PATTERN)
sim_verdict = if [ $$rc -eq 124 ]; then result="FAIL (timeout after $(1) s)"; \
	elif [ $$rc -ne 0 ]; then result="FAIL (exit $$rc)"; \
	elif grep -q -E '$(2)' $$log; then result="FAIL (error in log)"; \
	elif ! grep -q '^TEST PASSED' $$log; then result="FAIL (no TEST PASSED)"; \
	else result=PASS; fi
sim_result = $(call sim_verdict,$(SIM_TIMEOUT),$(SIM_FAIL_PATTERN))

# $(call run_sim,FILELIST,TOP,EXTRA_ARGS,LABEL)
define run_sim
	@mkdir -p $(@D)
	@log=$(basename $@).log; \
	if [ -f $(1) ]; then \
	  timeout $(SIM_TIMEOUT) $(call sim_cmd,$(1),$(2),$(SEED),$(BUILD_NUM),$(3)) > $$log 2>&1; rc=$$?; \
	else \
	  echo "$(1) is missing" > $$log; rc=1; \
	fi; \
	$(sim_result); \
	echo "$$result" > $@; \
	echo "$$result  $(4)  $$log"
endef

$(OUT_BUILD)/unit/%.result: FORCE
	$(call run_sim,dv/unit/$*/files.f,tb_$*,,unit $*)

# tests named random_init* start from a random two-state state of the design
# SIM_ARGS adds plusargs to a top-level test, such as +trace or +lines=N
SIM_ARGS ?=
test_args = +TEST=$(1) $(if $(filter random_init%,$(1)),$(SIM_RANDOM_INIT)) $(SIM_ARGS)

$(OUT_BUILD)/test/%.result: FORCE
	$(call run_sim,$(TB_LIST),$(TB_TOP),$(call test_args,$*),test $*)

# unit tests last, since each takes seconds
test: $(TEST_RESULTS) $(UNIT_RESULTS)
	@test -f $(TEST_LIST) || echo "no $(TEST_LIST): no top-level tests"
	@passed=0; failed=0; known=0; \
	for result in $(UNIT_RESULTS) $(TEST_RESULTS); do \
	  name=$$(basename $$result .result); kind=$$(basename $$(dirname $$result)); \
	  [ $$kind = unit ] && name=unit/$$name; \
	  if [ "$$(cat $$result)" = PASS ]; then passed=$$((passed + 1)); \
	  elif echo " $(KNOWN) " | grep -q " $$name "; then known=$$((known + 1)); echo "known issue: $$name"; \
	  else failed=$$((failed + 1)); echo "failed: $$name"; fi; \
	done; \
	echo "$$known known issues failed as listed in $(KNOWN_LIST)"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

$(UNITS:%=unit-%): unit-%: $(OUT_BUILD)/unit/%.result
	@[ "$$(cat $<)" = PASS ]

# measurement tests print each figure beside its target
$(ALL_TESTS:%=test-%): test-%: $(OUT_BUILD)/test/%.result
	@grep -h ', target' $(basename $<).log || true
	@[ "$$(cat $<)" = PASS ]

# protocol models, outside ci
model:
	@test -x model/run.sh || { echo "model: model/run.sh is missing"; exit 1; }
	model/run.sh

# one-line rtl faults of mutants/table.tsv, each against its unit test, then the equivalence
# proofs of the waived rows
mutants:
	@status=0; MUTANT_WORK=$(abspath $(OUT))/mutants mutants/run.sh || status=1; mutants/prove.sh || status=1; exit $$status

# equivalence proofs of the waived mutants alone
mutant-proofs:
	@mutants/prove.sh

# line and branch coverage of rtl/: one instrumented testbench per build, every test of the list on it
COV_DIR := $(OUT)/cov/$(BUILD)
COV_OBJ := $(COV_DIR)/obj
COV_RESULTS := $(TEST_ORDER:%=$(COV_DIR)/run/%.result)
COV_EXCLUDE := cov/exclude.txt
COV_MIN := 90

cov_test_args = +TEST=$(1) $(if $(filter random_init%,$(1)),$(COV_RANDOM_INIT))

$(COV_DIR)/run/%.result: FORCE
	@mkdir -p $(COV_DIR)/run/$*
	@log=$(COV_DIR)/run/$*/sim.log; dat=$(COV_DIR)/run/$*/coverage.dat; rm -f $$dat; \
	if [ -x $(COV_OBJ)/V$(TB_TOP) ]; then \
	  timeout $(COV_TIMEOUT) $(call cov_run_cmd,$(COV_OBJ),$(TB_TOP),$(SEED),$$dat,$(call cov_test_args,$*)) > $$log 2>&1; rc=$$?; \
	else \
	  echo "$(COV_OBJ)/V$(TB_TOP) is missing" > $$log; rc=1; \
	fi; \
	$(call sim_verdict,$(COV_TIMEOUT),$(COV_FAIL_PATTERN)); \
	if [ "$$result" = PASS ] && [ ! -s $$dat ]; then result="FAIL (no coverage data)"; fi; \
	echo "$$result" > $@; \
	echo "$$result  coverage $*  $$log"

# the instrumented testbench alone, for a look at one test
coverage-build:
	@rm -rf $(COV_OBJ) && mkdir -p $(COV_DIR)
	@MAKEFLAGS= $(call cov_build_cmd,$(TB_LIST),$(TB_TOP),$(BUILD_NUM),$(COV_OBJ)) > $(COV_DIR)/build.log 2>&1 || \
	  { echo "coverage $(BUILD): build failed, see $(COV_DIR)/build.log"; exit 1; }
	@echo "coverage $(BUILD): $(COV_OBJ)/V$(TB_TOP) built"

# one test on that testbench
$(TESTS:%=cov-%): cov-%: $(COV_DIR)/run/%.result
	@[ "$$(cat $<)" = PASS ]

coverage:
	@for tool in $(COV_COMMANDS) python3; do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@test -n "$(TESTS)" || { echo "coverage: no tests for build $(BUILD) in $(TEST_LIST)"; exit 1; }
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@echo "coverage $(BUILD): building $(TB_TOP), log in $(COV_DIR)/build.log"
	@$(MAKE) --no-print-directory coverage-build
	@$(MAKE) --no-print-directory -j$(COV_JOBS) $(COV_RESULTS) || true
	@$(call check_results,,$(COV_RESULTS)); \
	$(call cov_merge_cmd,$(COV_DIR)/merged.dat,$(COV_DIR)/merged.info,$$(ls $(COV_DIR)/run/*/coverage.dat 2> /dev/null)) > $(COV_DIR)/merge.log 2>&1 || \
	  { echo "coverage $(BUILD): merge failed, see $(COV_DIR)/merge.log"; exit 1; }; \
	python3 cov/report.py --min $(COV_MIN) --exclude $(COV_EXCLUDE) $(COV_DIR)/merged.dat > $(COV_DIR)/report.txt; \
	rc=$$?; cat $(COV_DIR)/report.txt; [ $$rc -eq 0 ] || failed=1; \
	[ $$failed -eq 0 ] || echo "coverage $(BUILD): FAILED"; \
	exit $$failed

include syn/synth.mk

# layout of the top whole and unit by unit, each from pnr/config.mk and the synthesis constraints
# every unit is laid out in the small build, which holds under 150,000 cells in each of them, with the
# data array as one bank of four; the top holds the slice whole, which has 415,000 cells in the small
# build, so it is laid out in the formal build
# the largest come first, so that make -j starts them first
PNR_LAYOUTS := fl_top.formal fl_axs.small fl_dat_bank.small fl_msh.small fl_axs_rob.small fl_tag.small \
  fl_pfe.small fl_wbb.small fl_mem.small fl_csr.small fl_thr.small fl_mnt.small fl_qos.small
PNR_OUT := $(OUT)/pnr
PNR_CONFIG := pnr/config.mk
PNR_COMMIT := $(shell git describe --always --dirty=+ 2> /dev/null || echo unknown)
PNR_RESULTS := $(PNR_LAYOUTS:%=$(PNR_OUT)/%/layout.info)
PNR_UNIT ?=

layout_unit = $(basename $(1))
layout_build = $(patsubst .%,%,$(suffix $(1)))
layout_synth = $(PNR_OUT)/$(1)/synth
layout_netlist = $(call layout_synth,$(1))/unit/$(call layout_unit,$(1)).v
layout_stages = $(basename $(call layout_netlist,$(1)))-stages
layout_routed = $(PNR_OUT)/$(1)/results/asap7/$(call layout_unit,$(1))/base/6_final.v
layout_rtl = $(PNR_OUT)/$(1)/rtl/$(notdir $(RTL_LIST))
layout_libs = $(PNR_CELL_LIBS) $(call pnr_macro_libs,$(call layout_routed,$(1)))

# layout.info records unit, build, commit, the result of synthesis, the exit of the flow, its cores and its
# wall time, which the report reads
# the rtl is copied first, so that synthesis and the equivalence proof read the same sources; a netlist
# that misses the estimate of synthesis is still laid out, so that the layout tells by how much
# synthesis writes into the layout's folder, because the netlist tests synthesize fl_top of the formal
# build into the shared one
$(PNR_OUT)/%/layout.info: FORCE
	@rm -rf $(@D) && mkdir -p $(@D) && cp -r $(dir $(RTL_LIST)) $(@D)/rtl
	@echo "pnr $*: synthesis and layout, logs in $(@D)"
	@if $(MAKE) --no-print-directory synth-unit UNIT=$(call layout_unit,$*) BUILD=$(call layout_build,$*) \
	    RTL_LIST=$(call layout_rtl,$*) SYNTH_DIR=$(abspath $(call layout_synth,$*)) > $(@D)/synth.log 2>&1; then \
	  synthesis=met; \
	elif [ -s $(call layout_netlist,$*) ]; then \
	  synthesis=missed; \
	else \
	  synthesis=failed; \
	fi; \
	status=none; seconds=0; \
	if [ $$synthesis != failed ]; then \
	  start=$$(date +%s); \
	  $(call pnr_flow_cmd,$(PNR_CONFIG),$(@D),$(call layout_unit,$*),$(call layout_netlist,$*)) > $(@D)/flow.log 2>&1; \
	  status=$$?; seconds=$$(( $$(date +%s) - start )); \
	fi; \
	printf 'unit %s\nbuild %s\ncommit %s\nsynthesis %s\nflow_exit %s\ncores %s\nseconds %s\n' \
	  $(call layout_unit,$*) $(call layout_build,$*) $(PNR_COMMIT) $$synthesis $$status $(PNR_CORES) $$seconds > $@

# the release check: every layout, the equivalence of every routed netlist with its rtl, and the netlist
# simulations of the formal build; each part runs even where an earlier one failed, and any miss fails
pnr:
	@status=0; \
	$(MAKE) --no-print-directory $(PNR_RESULTS) || status=1; \
	$(call pnr_report_cmd,$(PNR_RESULTS:%/layout.info=%)) || status=1; \
	$(MAKE) --no-print-directory equiv || status=1; \
	$(MAKE) --no-print-directory gls gls-reset BUILD=formal || status=1; \
	if [ $$status -eq 0 ]; then echo "pnr: layouts, equivalence and netlist simulation pass"; \
	else echo "pnr: FAILED"; fi; \
	exit $$status

# one unit of the list, PNR_UNIT=<module>
pnr-unit:
	@test -n "$(filter $(PNR_UNIT).%,$(PNR_LAYOUTS))" || \
	  { echo "pnr-unit: PNR_UNIT must be one of $(basename $(PNR_LAYOUTS))"; exit 1; }
	@$(MAKE) --no-print-directory $(PNR_OUT)/$(filter $(PNR_UNIT).%,$(PNR_LAYOUTS))/layout.info
	@$(call pnr_report_cmd,$(PNR_OUT)/$(filter $(PNR_UNIT).%,$(PNR_LAYOUTS)))

# the table of the layouts on disk, without running them
pnr-report:
	@$(call pnr_report_cmd,$(PNR_RESULTS:%/layout.info=%))

# every routed netlist against its rtl
EQUIV_RESULTS := $(PNR_LAYOUTS:%=$(PNR_OUT)/%/equiv/result)

$(PNR_OUT)/%/equiv/result: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)/in
	@unit=$(call layout_unit,$*); \
	if [ ! -f $(call layout_routed,$*) ]; then \
	  result="FAIL (no routed netlist)"; \
	elif ! cp $(call layout_routed,$*) $(@D)/in/net.v || ! cp -r $(call layout_stages,$*) $(@D)/in/stages || \
	  ! $(call equiv_ref_cmd,$$unit,$(BUILD_NUM_$(call layout_build,$*)),$(call layout_rtl,$*),$(call layout_libs,$*),$(@D)/in/ref.v) \
	  > $(@D)/ref.log 2>&1; then \
	  result="FAIL (no stages or no reference, see $(@D)/ref.log)"; \
	elif ! $(call equiv_job_cmd,$$unit,$(@D)/in/ref.v.findings,in/stages,$(call layout_libs,$*)) > $(@D)/job.yaml; then \
	  result="FAIL (no job)"; \
	else \
	  ( $(call equiv_run_cmd,$(@D)) ) > $(@D)/run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q -E '$(EQUIV_PASS_PATTERN)' $(@D)/run.log; then \
	    result="PASS ($$(grep -h '^golden_x' $(@D)/job.yaml))"; \
	  else \
	    result="FAIL (exit $$rc)"; \
	  fi; \
	fi; \
	echo "$$result" > $@; \
	echo "$$result  equiv $*  $(@D)/run.log"

equiv: $(EQUIV_RESULTS)
	@failed=0; for result in $^; do grep -q '^PASS' $$result || failed=1; done; exit $$failed

# netlist simulation of the synthesized top, from unknown values
# the netlist takes the testbench without the rtl lists, and FL_NETLIST leaves out the binds into rtl modules
GLS_OUT := $(OUT)/gls/$(BUILD)
GLS_NETLIST := $(OUT)/synth/$(BUILD)/unit/$(TOP).v
GLS_RESET_TB := dv/gls/tb_gls_reset.sv

$(GLS_OUT)/netlist.done: FORCE
	@mkdir -p $(@D)
	@$(MAKE) --no-print-directory synth-unit UNIT=$(TOP) BUILD=$(BUILD) > $(@D)/synth.log 2>&1 || \
	  { echo "gls: synthesis failed, see $(@D)/synth.log"; exit 1; }
	@touch $@

$(GLS_OUT)/tb.f: $(GLS_OUT)/netlist.done
	@{ echo $(abspath $(GLS_NETLIST)); for model in $(GLS_CELL_MODELS); do echo $$model; done; \
	  awk -v dir=$(CURDIR)/$(dir $(TB_LIST)) '/^ *(#|\/\/|$$)/ || /rtl\/fl_(rtl|chk)\.f/ {next} \
	    /^-F / {print "-F " dir $$2; next} /^\+incdir\+/ {print "+incdir+" dir substr($$0, 9); next} {print dir $$0}' \
	    $(TB_LIST); } > $@

$(GLS_OUT)/reset.f: $(GLS_OUT)/netlist.done
	@{ echo $(abspath $(GLS_NETLIST)); for model in $(GLS_CELL_MODELS); do echo $$model; done; \
	  echo $(CURDIR)/$(GLS_RESET_TB); echo +incdir+$(CURDIR)/rtl/include; } > $@

# tests of the list that run on the netlist; without commits the model checks every answer against the writes
# that may have reached it, and it predicts no counter, error log or maintenance outcome there
GLS_TESTS := smoke registers_directed bursts random_traffic line_collisions

# $(call run_gls,FILELIST,TOP,EXTRA_ARGS,LOG) sets result
define run_gls
	log=$(4); \
	timeout $(SIM_TIMEOUT) $(call gls_cmd,$(1),$(2),$(SEED),$(BUILD_NUM),$(3)) > $$log 2>&1; rc=$$?; \
	$(sim_result)
endef

$(GLS_OUT)/%.result: $(GLS_OUT)/tb.f FORCE
	@$(call run_gls,$<,$(TB_TOP),+TEST=$*,$(basename $@).log); \
	echo "$$result" > $@; \
	echo "$$result  netlist $*  $(basename $@).log"

# known issues are named gls/<test>
gls: $(GLS_TESTS:%=$(GLS_OUT)/%.result)
	@$(call check_results,gls/,$^); exit $$failed

gls-reset: $(GLS_OUT)/reset.f
	@$(call run_gls,$<,tb_gls_reset,,$(GLS_OUT)/reset.log); \
	echo "$$result  netlist reset  $(GLS_OUT)/reset.log"; \
	[ "$$result" = PASS ]

# proofs at the formal build, each one must end PASS
formal:
	@FORMAL_OUT=$(OUT)/formal formal/run.sh $(FORMAL_PROOFS)

# slice proofs too long for the CI run, with their own time limit, then the deliberate test bugs
# of formal/faults.tsv, each of which must fail its proof
FORMAL_DEEP_LIMIT ?= 5400
formal-deep:
	@status=0; \
	FORMAL_OUT=$(OUT)/formal-deep FORMAL_LIMIT=$(FORMAL_DEEP_LIMIT) formal/run.sh \
	  $(if $(FORMAL_PROOFS),$(FORMAL_PROOFS),--file slice_deep.sby slice_filled.sby) || status=1; \
	$(if $(FORMAL_PROOFS),,FORMAL_OUT=$(OUT)/formal-faults FORMAL_LIMIT=$(FORMAL_DEEP_LIMIT) formal/faults.sh || status=1;) \
	exit $$status

clean:
	rm -rf $(OUT)

FORCE:
