# ============================================================================
# synth.mk : gatesyn synthesis and timing, ASAP7 slow corner
# ============================================================================
# Each target writes $(SYN_BUILD)/results.txt and fails on a missed clock.

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
SYN_TOP       ?= cwk_vce
SYN_FILE_LIST ?= rtl/cwk_vce.f
SYN_SDC       ?= syn/cwk_vce.sdc
SYN_BUILD     ?= build/syn
SYN_UNITS     ?= ingress feq canceller egress coef_store error_former \
                 monitor updater line_ctrl regs
SYN_DEFINES   ?= CWK_RAM_MACRO=1

# ----------------------------------------------------------------------------
# Tool
# ----------------------------------------------------------------------------
SYN_TOOL       ?= gatesyn
SYN_SCRIPT     ?= tools/synth.tcl
SYN_STA        ?= sta
SYN_STA_SCRIPT ?= tools/synth_sta.tcl
SYN_EFFORT     ?= high
SYN_THREADS    ?= 8

# ----------------------------------------------------------------------------
# Platform (slow corner: SS, 0.63 V, 100 C)
# ----------------------------------------------------------------------------
SYN_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR    ?= $(SYN_PLATFORM)/lib/NLDM
SYN_VT         ?= RVT
SYN_LIB_FILES  ?= $(SYN_LIB_DIR)/asap7sc7p5t_AO_$(SYN_VT)_SS_nldm_211120.lib.gz     \
                  $(SYN_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYN_VT)_SS_nldm_220122.lib.gz \
                  $(SYN_LIB_DIR)/asap7sc7p5t_OA_$(SYN_VT)_SS_nldm_211120.lib.gz     \
                  $(SYN_LIB_DIR)/asap7sc7p5t_SEQ_$(SYN_VT)_SS_nldm_220123.lib       \
                  $(SYN_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYN_VT)_SS_nldm_211120.lib.gz
SYN_MACROS     ?= fakeregfile_128x64
SYN_MACRO_LIBS ?= $(foreach macro,$(SYN_MACROS),$(SYN_LIB_DIR)/$(macro).lib)
SYN_MACRO_LEFS ?= $(foreach macro,$(SYN_MACROS),$(SYN_PLATFORM)/lef/$(macro).lef)
SYN_TECH_LEF   ?= $(SYN_PLATFORM)/lef/asap7_tech_1x_201209.lef \
                  $(SYN_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef
SYN_DONT_USE   ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYN_INPUTS      = $(SYN_LIB_FILES) $(SYN_MACRO_LIBS) $(SYN_MACRO_LEFS) $(SYN_TECH_LEF)

# ----------------------------------------------------------------------------
# One run: $(1) top module, $(2) output folder, $(3) defines if not the default
# ----------------------------------------------------------------------------
define syn_run
	@mkdir -p $(2)
	@rm -f $(2)/summary.txt
	@echo "synthesis of $(1) in $(2)"
	@SYN_LIB_FILES='$(strip $(SYN_LIB_FILES))' \
	SYN_MACRO_LIBS='$(strip $(SYN_MACRO_LIBS))' \
	SYN_MACRO_LEFS='$(strip $(SYN_MACRO_LEFS))' \
	SYN_TECH_LEF='$(strip $(SYN_TECH_LEF))' \
	SYN_DONT_USE='$(strip $(SYN_DONT_USE))' \
	SYN_DEFINES='$(strip $(if $(3),$(3),$(SYN_DEFINES)))' \
	SYN_EFFORT='$(SYN_EFFORT)' \
	SYN_THREADS='$(SYN_THREADS)' \
	TMPDIR=/tmp \
	$(SYN_TOOL) $(SYN_SCRIPT) $(1) $(SYN_FILE_LIST) $(2) $(SYN_SDC) > $(2)/synth.log 2>&1 \
	  || { tail -20 $(2)/synth.log; echo "synthesis of $(1) failed, see $(2)/synth.log"; exit 1; }
	@test -s $(2)/summary.txt || { echo "no summary for $(1)"; exit 1; }

endef

# ----------------------------------------------------------------------------
# Results table
# ----------------------------------------------------------------------------
define syn_results
	@{ \
	  echo "Synthesis on ASAP7 $(SYN_VT), slow corner (SS), clock 1739 ps, effort $(SYN_EFFORT)"; \
	  echo "Measured by make synth (block) and make synth-units (units)"; \
	  echo "Slack of record is the estimate of the layout; ideal is the plain timer before buffering"; \
	  echo; \
	  printf "%-22s %8s %9s %11s %10s %10s %12s %9s %6s %s\n" \
	    module cells registers area_um2 slack_ps ideal_ps ideal_tns_ps ideal_neg depth "worst path"; \
	  for summary in $(SYN_BUILD)/block/summary.txt $(SYN_BUILD)/unit/*/summary.txt; do \
	    if [ -s $$summary ]; then cat $$summary; fi; \
	  done; \
	  if [ -s $(SYN_BUILD)/block/sta_summary.txt ]; then \
	    echo; echo "OpenSTA on the block netlist (make synth-sta), ideal clocks, no wire parasitics:"; \
	    cat $(SYN_BUILD)/block/sta_summary.txt; \
	  fi; \
	  for estimate in $(SYN_BUILD)/block/estimate.rpt $(SYN_BUILD)/unit/*/estimate.rpt; do \
	    if grep -q '^Path from .* slack -' $$estimate 2>/dev/null; then \
	      echo; echo "Missed paths in $$estimate:"; \
	      grep '^Path from .* slack -' $$estimate | sed 's/: starts at .*, slack/, slack/'; \
	    fi; \
	  done; \
	} > $(SYN_BUILD)/results.txt
	@cat $(SYN_BUILD)/results.txt

endef

# The estimate slack is the fifth column of a summary line.
define syn_check
	@awk '$$5 < 0 { print "clock missed by", 0 - $$5, "ps in", $$1; missed = 1 } END { exit missed }' $(1)

endef

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: synth synth-units synth-sta synth-inputs

synth-inputs:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for input in $(SYN_INPUTS) $(SYN_FILE_LIST) $(SYN_SDC) $(SYN_SCRIPT); do \
	  test -f $$input || { echo "missing synthesis input $$input"; exit 1; }; \
	done

synth: synth-inputs
	$(call syn_run,$(SYN_TOP),$(SYN_BUILD)/block)
	$(call syn_results)
	$(call syn_check,$(SYN_BUILD)/block/summary.txt)

synth-units: synth-inputs
	$(foreach unit,$(SYN_UNITS),$(call syn_run,cwk_vce_$(unit),$(SYN_BUILD)/unit/$(unit)))
	$(call syn_results)
	$(call syn_check,$(SYN_BUILD)/unit/*/summary.txt)

synth-sta: synth-inputs
	@test -s $(SYN_BUILD)/block/$(SYN_TOP).v || { echo "no block netlist, run make synth first"; exit 1; }
	@rm -f $(SYN_BUILD)/block/sta_summary.txt
	@SYN_LIB_FILES='$(strip $(SYN_LIB_FILES))' \
	SYN_MACRO_LIBS='$(strip $(SYN_MACRO_LIBS))' \
	SYN_STA_TOP=$(SYN_TOP) \
	SYN_STA_NETLIST=$(SYN_BUILD)/block/$(SYN_TOP).v \
	SYN_STA_SDC=$(SYN_SDC) \
	SYN_STA_OUT=$(SYN_BUILD)/block \
	$(SYN_STA) -no_splash -exit $(SYN_STA_SCRIPT) > $(SYN_BUILD)/block/sta.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/block/sta.log; exit 1; }
	@test -s $(SYN_BUILD)/block/sta_summary.txt || { echo "no OpenSTA summary"; exit 1; }
	$(call syn_results)
	@awk '$$3 < 0 { print "OpenSTA: clock missed by", 0 - $$3, "ps in", $$1; missed = 1 } END { exit missed }' \
	  $(SYN_BUILD)/block/sta_summary.txt
