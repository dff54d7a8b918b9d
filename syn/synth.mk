# synthesis at the slow corner and the simulation of the macro branch

SYNTH_SDC := syn/fl.sdc
SYNTH_DIR := $(OUT)/synth/$(BUILD)
SYNTH_THREADS ?= 4

# arrays over 4,096 bits must sit behind the RAM wrappers, and synthesis refuses them; the limit
# may be raised on the command line for a trial only, and figures so measured say so
SYNTH_MEMORY_LIMIT ?=

# asap7 RVT cells at the slow corner, then the macros, whose Liberty files are in ns
SYNTH_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS := fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACROS:%=$(SYNTH_LIB_DIR)/%.lib)

# fractional drive strengths, scan and clock gate cells stay out, as in the layout flow
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# units of the slice, built as blocks so that each gets its own slack
SYNTH_UNITS := fl_axs fl_tag fl_dat fl_msh fl_wbb fl_mem fl_pfe fl_thr fl_qos fl_mnt fl_csr
SLICE_COUNT_large := 8
SLICE_COUNT_small := 2
SLICE_COUNT_formal := 1

# units whose outputs may follow an input only as an exception pair of the constraints allows, and
# the blocks laid out in place of theirs
SYNTH_BORDER_UNITS := $(SYNTH_UNITS) fl_dat_bank fl_axs_rob

# $(call synth_run,TOP,KEPT_MODULES,BOXED_MODULES,LOG,STAGES_DIR)
define synth_run
	@mkdir -p $(dir $(4))
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@echo "synthesis of $(1), build $(BUILD): log in $(4)"
	@FL_TOP=$(1) FL_BUILD=$(BUILD_NUM) FL_FILELIST=$(RTL_LIST) FL_SDC=$(SYNTH_SDC) \
	  FL_LIBS="$(SYNTH_LIBS)" FL_DONT_USE="$(SYNTH_DONT_USE)" FL_THREADS=$(SYNTH_THREADS) \
	  FL_KEEP="$(2)" FL_BOXES="$(3)" FL_STAGES="$(5)" FL_MEMORY_LIMIT=$(SYNTH_MEMORY_LIMIT) \
	  FL_FEEDTHROUGH=$(if $(filter $(1),$(SYNTH_BORDER_UNITS)),1,0) \
	  FL_OUT=$(basename $(4)).v \
	  $(synth_cmd) > $(4) 2>&1 || { tail -20 $(4); echo "synthesis of $(1) failed, see $(4)"; exit 1; }
endef

.PHONY: synth synth-unit test-macros

# the slice with its units as blocks, the top with the slices as boxes, every unit alone under
# its own port budgets, and the flat slice; the units' figures come from their own runs, because
# the shares that the block run gives to a unit's ports are guessed from the whole slice
SYNTH_SLICE_LOG = $(SYNTH_DIR)/fl_slice.log
SYNTH_TOP_LOG = $(SYNTH_DIR)/fl_top.log
SYNTH_UNIT_LOGS = $(SYNTH_UNITS:%=$(SYNTH_DIR)/unit/%.log)
SYNTH_FLAT_LOG = $(SYNTH_DIR)/unit/fl_slice.log

$(SYNTH_SLICE_LOG): FORCE
	$(call synth_run,fl_slice,$(SYNTH_UNITS),,$@)

$(SYNTH_TOP_LOG): FORCE
	$(call synth_run,fl_top,,fl_slice,$@)

$(SYNTH_UNIT_LOGS) $(SYNTH_FLAT_LOG): $(SYNTH_DIR)/unit/%.log: FORCE
	$(call synth_run,$*,,,$@)

# the port budgets of the constraints are checked against the slice's wiring as well
SYNTH_RTL_DIR = $(patsubst %/,%,$(dir $(RTL_LIST)))
SYNTH_BORDER_CHECK = python3 syn/boundary_check.py --sdc $(SYNTH_SDC) --slice $(SYNTH_RTL_DIR)/fl_slice.v \
  --rtl $(SYNTH_RTL_DIR)

synth: $(SYNTH_SLICE_LOG) $(SYNTH_TOP_LOG) $(SYNTH_UNIT_LOGS) $(SYNTH_FLAT_LOG)
	@$(SYNTH_BORDER_CHECK) > $(SYNTH_DIR)/borders.txt; borders=$$?; \
	  $(synth_check_cmd) --slice $(SYNTH_SLICE_LOG) --top $(SYNTH_TOP_LOG) \
	  --slices $(SLICE_COUNT_$(BUILD)) --units "$(SYNTH_UNITS)" --unit-dir $(SYNTH_DIR)/unit \
	  --flat $(SYNTH_FLAT_LOG) --sdc $(SYNTH_SDC) > $(SYNTH_DIR)/summary.txt; status=$$?; \
	  cat $(SYNTH_DIR)/borders.txt $(SYNTH_DIR)/summary.txt; \
	  [ $$borders -eq 0 ] && exit $$status; exit 1

# one module alone, flat, with the stages beside its netlist for the equivalence check
UNIT ?= fl_slice
SYNTH_UNIT_NETLIST = $(SYNTH_DIR)/unit/$(UNIT).v
SYNTH_UNIT_STAGES = $(SYNTH_DIR)/unit/$(UNIT)-stages

synth-unit:
	@test -f rtl/$(UNIT).v || { echo "synth-unit: no module file rtl/$(UNIT).v"; exit 1; }
	@rm -rf $(SYNTH_UNIT_STAGES)
	$(call synth_run,$(UNIT),,,$(SYNTH_DIR)/unit/$(UNIT).log,$(abspath $(SYNTH_UNIT_STAGES)))
	@$(synth_check_cmd) --unit $(SYNTH_DIR)/unit/$(UNIT).log \
	  $(if $(filter $(UNIT),$(SYNTH_BORDER_UNITS)),--sdc $(SYNTH_SDC)) > $(SYNTH_DIR)/unit/$(UNIT).txt; \
	  status=$$?; cat $(SYNTH_DIR)/unit/$(UNIT).txt; exit $$status

# the wrappers' macro branch in simulation: the library unit test and a few top-level tests
MACRO_TESTS ?= smoke bursts random_traffic
MACRO_SIM_ARGS = +define+FL_SYNTH_MACROS=1 -F $(MACRO_LIST)
MACRO_RESULTS := $(OUT_BUILD)/macros/unit-lib.result $(MACRO_TESTS:%=$(OUT_BUILD)/macros/%.result)

$(OUT_BUILD)/macros/unit-lib.result: FORCE
	$(call run_sim,dv/unit/lib/files.f,tb_lib,$(MACRO_SIM_ARGS),macros unit lib)

$(OUT_BUILD)/macros/%.result: FORCE
	$(call run_sim,$(TB_LIST),$(TB_TOP),$(call test_args,$*) $(MACRO_SIM_ARGS),macros test $*)

# known issues are named macros/<test>, or macros/unit-lib
test-macros: $(MACRO_RESULTS)
	@$(call check_results,macros/,$(MACRO_RESULTS)); exit $$failed
