# Synthesis, timing and layout on ASAP7

SYN_DIR ?= $(BUILD_DIR)/syn
SYN_BUILDS ?= single dual
SYN_CORES ?= 4
SYN_PATHS ?= 20
SYN_ABC_PERIOD_PS := 1739
UNIT ?= elw_cts

ASAP7_DIR = $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR = $(ASAP7_DIR)/lib/NLDM
SYN_STD_LIB_NAMES := \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib
SYN_STD_LIBS = $(addprefix $(SYN_DIR)/lib/,$(SYN_STD_LIB_NAMES))

# Fast corner (FF) libraries of the same cells, for hold. The macros have one
# Liberty file, and OpenSTA keeps a library name once, so the fast corner reads
# a copy of each under its own library name.
SYN_BC_LIB_NAMES := $(subst _SS_,_FF_,$(SYN_STD_LIB_NAMES))
SYN_BC_MACRO_LIBS = $(addprefix $(SYN_DIR)/lib/bc_,$(notdir $(SYN_MACRO_LIBS)))
SYN_BC_LIBS = $(addprefix $(SYN_DIR)/lib/,$(SYN_BC_LIB_NAMES))
SYN_MACRO_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/fake*.lib))
SYN_ENV = TMPDIR=/tmp \
	ELW_SYN_DIR=$(SYN_DIR) \
	ELW_STD_LIBS="$(SYN_STD_LIBS)" \
	ELW_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	ELW_BC_LIBS="$(SYN_BC_LIBS)" \
	ELW_BC_MACRO_LIBS="$(SYN_BC_MACRO_LIBS)" \
	ELW_DFF_LIB=$(SYN_DIR)/lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	ELW_ABC_PERIOD=$(SYN_ABC_PERIOD_PS) \
	ELW_KEEP_LEVELS=2 \
	ELW_PATH_COUNT=$(SYN_PATHS)

PNR_UNITS ?= elw_regs elw_tod elw_rpt elw_sla elw_dba elw_cts elw_plc elw_rng elw_map elw_brx elw_evt

CHECK_DIR = $(SYN_DIR)/check

# Simulate the macro view on the behavioral macro models instead of the plain
# arrays, for example make unit SIM_MACROS=1 BUILD_DIR=build/macros
ifeq ($(SIM_MACROS),1)
VERILATOR_SIM_FLAGS += -DELW_SYNTH_MACROS -f syn/elw_macros.f -y dv/macro
endif

.PHONY: synth synth-unit synth-check pnr syn-flow-home

syn-flow-home:
	@test -n "$(FLOW_HOME)" && test -d "$(ASAP7_DIR)" \
		|| (echo "FLOW_HOME does not point to OpenROAD-flow-scripts with asap7"; exit 1)

# Unpack the slow corner libraries, since abc reads only plain Liberty
$(SYN_DIR)/lib/%.lib: | syn-flow-home
	@mkdir -p $(dir $@)
	@if [ -f $(ASAP7_LIB_DIR)/$*.lib.gz ]; then gunzip -c $(ASAP7_LIB_DIR)/$*.lib.gz > $@; \
	  else cp $(ASAP7_LIB_DIR)/$*.lib $@; fi

# Rename the library of a macro for the fast corner
$(SYN_DIR)/lib/bc_%.lib: | syn-flow-home
	@mkdir -p $(dir $@)
	@sed -e '1s/^library *( *\([A-Za-z0-9_]*\) *)/library(\1_bc)/' $(ASAP7_LIB_DIR)/$*.lib > $@
	@grep -q '^library(.*_bc)' $@ || { echo "no library statement on line 1 of $*.lib"; rm -f $@; exit 1; }

# Synthesize, time and report one design. Arguments are the top module, the
# file list and the output name. The report is written before the exit status
# of the report script is passed on, so negative slack still leaves a report.
define syn_run
echo "synth $(3): yosys, log in $(SYN_DIR)/synth_$(3).log"; \
$(SYN_ENV) ELW_TOP=$(1) ELW_FILE_LIST=$(2) ELW_NAME=$(3) \
  yosys -c syn/elw_synth.tcl > $(SYN_DIR)/synth_$(3).log 2>&1 \
  || { grep -E "^synth |ERROR|rror:" $(SYN_DIR)/synth_$(3).log | tail -20; exit 2; }; \
grep -E "^synth " $(SYN_DIR)/synth_$(3).log; \
echo "synth $(3): OpenSTA, setup at the slow corner and hold at the fast corner, log in $(SYN_DIR)/sta_$(3).log"; \
$(SYN_ENV) ELW_TOP=$(1) ELW_NAME=$(3) \
  sta -no_init -exit syn/elw_sta.tcl > $(SYN_DIR)/sta_$(3).log 2>&1 \
  || { tail -20 $(SYN_DIR)/sta_$(3).log; exit 2; }; \
ELW_PATH_COUNT=$(SYN_PATHS) python3 syn/syn_report.py $(SYN_DIR) $(3) $(1) $(ASAP7_DIR)/lef
endef

# Synthesize and time every build at full size
synth: $(SYN_STD_LIBS) $(SYN_BC_LIBS) $(SYN_BC_MACRO_LIBS)
	@status=0; for build in $(SYN_BUILDS); do \
	  ( $(call syn_run,elw_top,rtl/elw_$$build.f,elw_top_$$build) ); \
	  result=$$?; \
	  if [ $$result -gt $$status ]; then status=$$result; fi; \
	done; \
	if [ $$status -eq 1 ]; then echo "synth: setup or hold slack is negative, see $(SYN_DIR)/report_*.txt"; fi; \
	if [ $$status -gt 1 ]; then echo "synth: a step failed, see the logs in $(SYN_DIR)"; fi; \
	if [ $$status -eq 0 ]; then echo "synth: every build met setup and hold timing"; fi; \
	exit $$status

# Synthesize and time one unit with its default parameters
synth-unit: $(SYN_STD_LIBS) $(SYN_BC_LIBS) $(SYN_BC_MACRO_LIBS)
	@grep -qE "^module $(UNIT)\b" rtl/$(UNIT).sv 2>/dev/null \
		|| { echo "synth-unit: no module $(UNIT) in rtl/$(UNIT).sv"; exit 2; }
	@$(call syn_run,$(UNIT),rtl/elw_single.f,$(UNIT))

# Compare the macro view of every RAM configuration in the design with the plain view
synth-check: | syn-flow-home
	@mkdir -p $(CHECK_DIR)
	@for build in $(SYN_BUILDS); do \
	  echo "synth-check: listing RAM wrappers of the $$build build"; \
	  TMPDIR=/tmp yosys -q -l $(CHECK_DIR)/elab_$$build.log -p "read_slang -D SYNTHESIS --keep-hierarchy \
	    --top elw_top -f rtl/elw_$$build.f; hierarchy -top elw_top; \
	    select elw_ram_*; write_json -selected $(CHECK_DIR)/rams_$$build.json" > /dev/null 2>&1 \
	    || { tail -20 $(CHECK_DIR)/elab_$$build.log; exit 1; }; \
	done
	@python3 syn/ram_configs.py $(CHECK_DIR)/ram_configs.svh \
		$(addprefix $(CHECK_DIR)/rams_,$(addsuffix .json,$(SYN_BUILDS)))
	@for kind in 1rw 1r1w; do \
	  verilator -E -P +incdir+rtl rtl/elw_ram_$$kind.sv \
	    | sed -e "s/\<elw_ram_$$kind\>/elw_ram_$${kind}_plain/" > $(CHECK_DIR)/elw_ram_$${kind}_plain.sv \
	    || exit 1; \
	done
	@echo "synth-check: building"
	@verilator $(VERILATOR_SIM_FLAGS) -DELW_SYNTH_MACROS -Mdir $(CHECK_DIR)/obj \
		+incdir+$(CHECK_DIR) -f syn/elw_macros.f rtl/elw_ram_1rw.sv rtl/elw_ram_1r1w.sv \
		$(CHECK_DIR)/elw_ram_1rw_plain.sv $(CHECK_DIR)/elw_ram_1r1w_plain.sv \
		-y dv/macro dv/macro/tb_ram_pair_1rw.sv dv/macro/tb_ram_pair_1r1w.sv \
		dv/macro/tb_ram_macros.sv --top-module tb_ram_macros -o sim \
		> $(CHECK_DIR)/build.log 2>&1 || { tail -40 $(CHECK_DIR)/build.log; exit 1; }
	@echo "synth-check: running"
	@$(CHECK_DIR)/obj/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 +verilator+quiet \
		| tee $(CHECK_DIR)/run.log
	@grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(CHECK_DIR)/run.log | tail -1 | grep -Eq '^[1-9][0-9]* passed, 0 failed$$'

# Lay out each unit with the stock flow, one after the other, and check the result
pnr: | syn-flow-home
	@mkdir -p $(SYN_DIR)/pnr
	@passed=0; failed=0; for unit in $(PNR_UNITS); do \
	  echo "pnr $$unit: OpenROAD flow, log in $(SYN_DIR)/pnr_$$unit.log"; \
	  if $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	      DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$$unit \
	      WORK_HOME=$(abspath $(SYN_DIR))/pnr NUM_CORES=$(SYN_CORES) \
	      > $(SYN_DIR)/pnr_$$unit.log 2>&1 \
	    && python3 syn/pnr_check.py $$unit $(abspath $(SYN_DIR))/pnr/logs/asap7/$$unit/base; then \
	    passed=$$((passed + 1)); \
	  else \
	    tail -5 $(SYN_DIR)/pnr_$$unit.log; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
