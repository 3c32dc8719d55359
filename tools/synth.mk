# ============================================================================
# synth.mk : gatesyn synthesis and timing, ASAP7 slow corner
# ============================================================================
# Each block writes its own results.txt and fails on a missed clock or a
# reset release without a recovery figure or outside its budget.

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

SYN_PCD_TOP       ?= cwk_pcd
SYN_PCD_FILE_LIST ?= rtl/cwk_pcd.f
SYN_PCD_SDC       ?= syn/cwk_pcd.sdc
SYN_PCD_BUILD     ?= $(SYN_BUILD)/pcd
SYN_PCD_UNITS     ?= ingress feedback feedforward egress coef_store regs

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
# One run: $(1) top module, $(2) output folder, $(3) defines, $(4) file list,
# $(5) constraints, each if not the canceller's default, and $(6) a folder for
# the inner stages, if wanted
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
	SYN_STAGES='$(6)' \
	TMPDIR=/tmp \
	$(SYN_TOOL) $(SYN_SCRIPT) $(1) $(or $(4),$(SYN_FILE_LIST)) $(2) $(or $(5),$(SYN_SDC)) > $(2)/synth.log 2>&1 \
	  || { tail -20 $(2)/synth.log; echo "synthesis of $(1) failed, see $(2)/synth.log"; exit 1; }
	@test -s $(2)/summary.txt || { echo "no summary for $(1)"; exit 1; }

endef

# ----------------------------------------------------------------------------
# Results table: $(1) build folder, $(2) block target, $(3) unit target
# ----------------------------------------------------------------------------
define syn_results
	@{ \
	  echo "Synthesis on ASAP7 $(SYN_VT), slow corner (SS), clock 1739 ps, effort $(SYN_EFFORT)"; \
	  echo "Measured by make $(2) (block) and make $(3) (units)"; \
	  echo "Slack of record is the estimate of the layout; ideal is the plain timer before buffering"; \
	  echo "Reset is the recovery slack of the synchronized reset against its budget, blocks only"; \
	  echo; \
	  printf "%-22s %8s %9s %11s %10s %9s %10s %12s %9s %6s %s\n" \
	    module cells registers area_um2 slack_ps reset_ps ideal_ps ideal_tns_ps ideal_neg depth "worst path"; \
	  for summary in $(1)/block/summary.txt $(1)/unit/*/summary.txt; do \
	    if [ -s $$summary ]; then cat $$summary; fi; \
	  done; \
	  if [ -s $(1)/block/sta_summary.txt ]; then \
	    echo; echo "OpenSTA on the block netlist (make synth-sta), ideal clocks, no wire parasitics:"; \
	    cat $(1)/block/sta_summary.txt; \
	  fi; \
	  echo; echo "Worst failing path of the plain timer:"; \
	  for failing in $(1)/block/failing.rpt $(1)/unit/*/failing.rpt; do \
	    if [ -s $$(dirname $$failing)/summary.txt ]; then \
	      module=$$(awk '{ print $$1 }' $$(dirname $$failing)/summary.txt); \
	      worst=$$(grep -m1 '^Endpoint' $$failing | \
	        sed 's/^Endpoint \(.*\), slack \(.*\), from \(.*\)$$/\3 -> \1, slack \2/'); \
	      printf "%-22s %s\n" $$module "$${worst:-none}"; \
	    fi; \
	  done; \
	  for estimate in $(1)/block/estimate.rpt $(1)/unit/*/estimate.rpt; do \
	    if grep -q '^Path from .* slack -' $$estimate 2>/dev/null; then \
	      echo; echo "Missed paths in $$estimate:"; \
	      grep '^Path from .* slack -' $$estimate | sed 's/: starts at .*, slack/, slack/'; \
	    fi; \
	  done; \
	} > $(1)/results.txt
	@cat $(1)/results.txt

endef

# The estimate slack is the fifth column of a summary line.
define syn_check
	@awk '$$5 < 0 { print "clock missed by", 0 - $$5, "ps in", $$1; missed = 1 } END { exit missed }' $(1)

endef

# The reset slack is the sixth column, and a block without it fails.
define syn_reset_check
	@awk '$$6 !~ /^-?[0-9.]+$$/ { print "no recovery figure of the reset in", $$1; failed = 1; next } \
	  $$6 < 0 { print "reset release misses its budget by", 0 - $$6, "ps in", $$1; failed = 1 } \
	  END { exit failed }' $(1)

endef

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: synth synth-units synth-vce synth-vce-units synth-pcd synth-pcd-units \
        synth-sta synth-inputs

synth-inputs:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for input in $(SYN_INPUTS) $(SYN_FILE_LIST) $(SYN_SDC) $(SYN_PCD_FILE_LIST) $(SYN_PCD_SDC) \
	    $(SYN_SCRIPT); do \
	  test -f $$input || { echo "missing synthesis input $$input"; exit 1; }; \
	done

# Both blocks run even when the first misses its clock, and either miss fails.
synth:
	@$(MAKE) --no-print-directory -k synth-vce synth-pcd

synth-units:
	@$(MAKE) --no-print-directory -k synth-vce-units synth-pcd-units

# ----------------------------------------------------------------------------
# Canceller
# ----------------------------------------------------------------------------
synth-vce: synth-inputs
	$(call syn_run,$(SYN_TOP),$(SYN_BUILD)/block)
	$(call syn_results,$(SYN_BUILD),synth-vce,synth-vce-units)
	$(call syn_check,$(SYN_BUILD)/block/summary.txt)
	$(call syn_reset_check,$(SYN_BUILD)/block/summary.txt)

synth-vce-units: synth-inputs
	$(foreach unit,$(SYN_UNITS),$(call syn_run,cwk_vce_$(unit),$(SYN_BUILD)/unit/$(unit)))
	$(call syn_results,$(SYN_BUILD),synth-vce,synth-vce-units)
	$(call syn_check,$(SYN_BUILD)/unit/*/summary.txt)

# ----------------------------------------------------------------------------
# Precoder
# ----------------------------------------------------------------------------
synth-pcd: synth-inputs
	$(call syn_run,$(SYN_PCD_TOP),$(SYN_PCD_BUILD)/block,,$(SYN_PCD_FILE_LIST),$(SYN_PCD_SDC))
	$(call syn_results,$(SYN_PCD_BUILD),synth-pcd,synth-pcd-units)
	$(call syn_check,$(SYN_PCD_BUILD)/block/summary.txt)
	$(call syn_reset_check,$(SYN_PCD_BUILD)/block/summary.txt)

synth-pcd-units: synth-inputs
	$(foreach unit,$(SYN_PCD_UNITS),$(call syn_run,cwk_pcd_$(unit),$(SYN_PCD_BUILD)/unit/$(unit),,$(SYN_PCD_FILE_LIST),$(SYN_PCD_SDC)))
	$(call syn_results,$(SYN_PCD_BUILD),synth-pcd,synth-pcd-units)
	$(call syn_check,$(SYN_PCD_BUILD)/unit/*/summary.txt)

# ----------------------------------------------------------------------------
# OpenSTA cross-check of the canceller netlist
# ----------------------------------------------------------------------------
synth-sta: synth-inputs
	@test -s $(SYN_BUILD)/block/$(SYN_TOP).v || { echo "no block netlist, run make synth-vce first"; exit 1; }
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
	$(call syn_results,$(SYN_BUILD),synth-vce,synth-vce-units)
	@awk '$$3 < 0 { print "OpenSTA: clock missed by", 0 - $$3, "ps in", $$1; missed = 1 } END { exit missed }' \
	  $(SYN_BUILD)/block/sta_summary.txt
