# ============================================================================
# pnr.mk : unit layout, equivalence and netlist tests
# ============================================================================

# ----------------------------------------------------------------------------
# Size and units
# ----------------------------------------------------------------------------
# Every unit is laid out alone from one config and one SDC. The units that
# synthesize to fewer than 40,000 cells at full size (make synth-units) are
# laid out at full size. The updater (about 63,000 cells) is laid out whole
# at 2 lines and 4 tones, and its six submodules, each under 40,000 cells,
# at full size, the fold datapath first. The block netlist of the netlist
# tests is the 2-line, 4-tone build, as the smallest build still synthesizes
# to about 86,000 cells.
PNR_BUILD           ?= build/pnr
PNR_FULL_DEFINES    ?= CWK_RAM_MACRO=1
PNR_REDUCED_DEFINES ?= CWK_RAM_MACRO=1 CWK_VCE_NUM_LINES=2 CWK_VCE_MAX_TONES=4
PNR_UPD_UNITS       ?= upd_fold upd_lms upd_feq upd_join upd_seq upd_commit
PNR_FULL_UNITS      ?= $(PNR_UPD_UNITS) ingress feq canceller egress coef_store \
                       error_former monitor line_ctrl regs
PNR_REDUCED_UNITS   ?= updater
PNR_UNITS           ?= $(PNR_FULL_UNITS) $(PNR_REDUCED_UNITS)
PNR_DEFINES         ?= $(PNR_REDUCED_DEFINES)
PNR_TOP             ?= cwk_vce
PNR_CONFIG          ?= syn/pnr/config.mk
PNR_SDC             ?= syn/pnr/cwk_vce_pnr.sdc
PNR_REPORTER        ?= syn/pnr/route_report.tcl
PNR_RESET_TB        ?= syn/pnr/cwk_vce_reset_tb.sv
PNR_RESET_TOP       ?= cwk_vce_reset_tb
PNR_PKG             ?= rtl/cwk_vce_pkg.sv
PNR_TB_LIST         ?= $(TB_LIST)
PNR_MODEL_C         ?= $(MODEL_C)
PNR_MODEL_INC       ?= dv/model
PNR_TEST            ?= smoke
PNR_SEED            ?= 1
PNR_PREFIX          ?= cwk_vce
PNR_FILE_LIST       ?= $(SYN_FILE_LIST)
PNR_SYN_SDC         ?= $(SYN_SDC)
PNR_NETLIST_TESTS   ?= 1
PNR_TARGET          ?= pnr
PNR_EQ_RESET_UNITS  ?=
PNR_EQ_HINT_UNITS   ?=
PNR_EQ_XCARE_UNITS  ?=

# The precoder's units go through the same steps under its own prefix and
# folder. The proofs of its egress and feedback start from two cycles of
# reset, because from any power-up state the checker finds no register
# relation and gives no answer. The feedback reads its three-entry context
# arrays with two-bit indices, which the reference holds as x past the end,
# and its proof gives no answer until such an x may take any value. All six
# units are laid out at full size, the feedback unit (about 41,200 cells)
# included. The feedback and feedforward units also write their inner stages,
# which the checker takes as hints through the lane multipliers. The block
# netlist of the netlist tests is built at 2 lines and 4 tones, and runs the
# precoder's own testbench and reset test.
PNR_PCD_VARS = PNR_PREFIX=cwk_pcd PNR_FILE_LIST=$(SYN_PCD_FILE_LIST) PNR_SYN_SDC=$(SYN_PCD_SDC) \
               PNR_BUILD=$(PNR_BUILD)/pcd PNR_TARGET=pnr-pcd \
               PNR_EQ_RESET_UNITS="egress feedback" PNR_EQ_HINT_UNITS="feedback feedforward" \
               PNR_EQ_XCARE_UNITS=feedback \
               PNR_FULL_UNITS="ingress feedback feedforward egress coef_store regs" \
               PNR_REDUCED_UNITS= \
               PNR_REDUCED_DEFINES="CWK_RAM_MACRO=1 CWK_PCD_NUM_LINES=2 CWK_PCD_MAX_TONES=4" \
               PNR_DEFINES="CWK_RAM_MACRO=1 CWK_PCD_NUM_LINES=2 CWK_PCD_MAX_TONES=4" \
               PNR_TOP=cwk_pcd PNR_PKG=rtl/cwk_pcd_pkg.sv PNR_TB_LIST=dv/pcd/tb/cwk_pcd_tb.f \
               PNR_MODEL_C="$(wildcard dv/pcd/model/cwk_pcd_model*.c) dv/pcd/model/cwk_pcd_chan.c" \
               PNR_MODEL_INC=dv/pcd/model \
               PNR_RESET_TB=syn/pnr/cwk_pcd_reset_tb.sv PNR_RESET_TOP=cwk_pcd_reset_tb

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
PNR_ROUTER      ?= $(shell command -v laypnr)
PNR_ROUTER_VER  ?= laypnr -version
PNR_EQ          ?= eqcheck
PNR_EQ_VER      ?= eqcheck --version
PNR_EQ_WALL     ?= 900
PNR_SIM         ?= poppy
PNR_CELL_MODELS ?= $(sort $(wildcard $(SYN_PLATFORM)/verilog/stdcell/asap7sc7p5t_*_$(SYN_VT)_TT_*.v)) \
                   $(SYN_PLATFORM)/verilog/stdcell/empty.v

pnr_empty :=
pnr_space := $(pnr_empty) $(pnr_empty)
pnr_comma := ,

pnr_unit_defines = $(if $(filter $(1),$(PNR_REDUCED_UNITS)),$(PNR_REDUCED_DEFINES),$(PNR_FULL_DEFINES))

pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
           -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
           PNR_UNIT=$(1) PNR_PREFIX=$(PNR_PREFIX) PNR_BUILD_DIR=$(abspath $(PNR_BUILD)) \
           OPENROAD_EXE=$(PNR_ROUTER) \
           NUM_CORES=$(NPROC)

pnr_sim = $(PNR_SIM) sim --timescale 1ns/1ps -nospecify $(addprefix +define+,$(PNR_DEFINES)) \
          $(PNR_PKG) $(PNR_BUILD)/block/syn/$(PNR_TOP).v $(PNR_CELL_MODELS)

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
# Every step runs even when an earlier unit fails. pnr-check then reads each
# step's status and report and fails on any that is missing or short.
.PHONY: pnr pnr-pcd pnr-units pnr-inputs pnr-synth pnr-gls pnr-check pnr-versions

pnr:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory -k $(PNR_UNITS:%=pnr-unit-%) pnr-gls || true
	@$(MAKE) --no-print-directory pnr-check

pnr-pcd:
	@$(MAKE) --no-print-directory $(PNR_PCD_VARS) pnr-synth
	@$(MAKE) --no-print-directory -k $(PNR_PCD_VARS) pnr-units pnr-gls || true
	@$(MAKE) --no-print-directory $(PNR_PCD_VARS) pnr-check

# One precoder unit's proof again, from the layout of the last make pnr-pcd
pnr-pcd-eq-%:
	@$(MAKE) --no-print-directory $(PNR_PCD_VARS) pnr-eq-$* || true
	@$(MAKE) --no-print-directory $(PNR_PCD_VARS) pnr-check

pnr-units: $(PNR_UNITS:%=pnr-unit-%)

pnr-inputs: synth-inputs
	@test -n "$(PNR_ROUTER)" || { echo "router not found"; exit 1; }
	@command -v $(PNR_EQ) > /dev/null || { echo "missing $(PNR_EQ)"; exit 1; }
	@command -v $(PNR_SIM) > /dev/null || { echo "missing $(PNR_SIM)"; exit 1; }
	@for input in $(PNR_CONFIG) $(PNR_SDC) $(PNR_REPORTER) $(PNR_RESET_TB) $(PNR_CELL_MODELS); do \
	  test -f $$input || { echo "missing layout input $$input"; exit 1; }; \
	done

pnr-versions:
	@$(PNR_ROUTER_VER)
	@$(PNR_EQ_VER)

# ----------------------------------------------------------------------------
# Synthesis of the layout builds
# ----------------------------------------------------------------------------
# The block netlist feeds the netlist tests, the unit netlists the layouts.
pnr-synth: pnr-inputs
	@rm -rf $(PNR_BUILD)
	$(if $(filter 1,$(PNR_NETLIST_TESTS)),$(call syn_run,$(PNR_TOP),$(PNR_BUILD)/block/syn,$(PNR_DEFINES),$(PNR_FILE_LIST),$(PNR_SYN_SDC)))
	$(foreach unit,$(PNR_UNITS),$(call syn_run,$(PNR_PREFIX)_$(unit),$(PNR_BUILD)/$(unit)/syn,$(call pnr_unit_defines,$(unit)),$(PNR_FILE_LIST),$(PNR_SYN_SDC),$(if $(filter $(unit),$(PNR_EQ_HINT_UNITS)),$(abspath $(PNR_BUILD)/$(unit)/syn/stages))))

# ----------------------------------------------------------------------------
# Layout, report and equivalence of one unit
# ----------------------------------------------------------------------------
# Each status file holds the exit code and the seconds taken. The routed
# netlist is proved against the RTL of the same size, with registers free to
# be merged or moved, and only exit 0 counts.
pnr-unit-%:
	@$(MAKE) --no-print-directory pnr-layout-$*
	@$(MAKE) --no-print-directory pnr-eq-$*

pnr-layout-%:
	@test -s $(PNR_BUILD)/$*/syn/$(PNR_PREFIX)_$*.v || { echo "no netlist of $*, run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_BUILD)/$*/flow $(PNR_BUILD)/$*/eq $(PNR_BUILD)/$*/*.status $(PNR_BUILD)/$*/route_report.txt
	@echo "layout of $*"
	@start=$$(date +%s); rc=0; \
	$(call pnr_flow,$*) finish > $(PNR_BUILD)/$*/flow.log 2>&1 || rc=$$?; \
	if [ $$rc = 0 ]; then \
	  PNR_REPORT=$(abspath $(PNR_BUILD)/$*/route_report.txt) \
	  $(call pnr_flow,$*) run RUN_SCRIPT=$(abspath $(PNR_REPORTER)) \
	    > $(PNR_BUILD)/$*/route_report.log 2>&1 || rc=$$?; \
	fi; \
	echo "$$rc $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/$*/layout.status; \
	[ $$rc = 0 ] || { tail -20 $(PNR_BUILD)/$*/flow.log; echo "layout of $* failed"; exit 1; }

# The proof of one routed unit, also alone from the layout it finds.
pnr-eq-%:
	@test -s $(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v || { echo "no routed netlist of $*"; exit 1; }
	@rm -rf $(PNR_BUILD)/$*/eq $(PNR_BUILD)/$*/eq.status
	@echo "equivalence of $*"
	@mkdir -p $(PNR_BUILD)/$*/eq/in
	@cp $(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_BUILD)/$*/eq/in/net.v
	$(if $(filter $*,$(PNR_EQ_HINT_UNITS)),@cp -r $(PNR_BUILD)/$*/syn/stages $(PNR_BUILD)/$*/eq/in/st)
	@$(SYN_TOOL) ref --top $(PNR_PREFIX)_$* $(addprefix -D ,$(call pnr_unit_defines,$*)) \
	  $(addprefix --lib ,$(SYN_MACRO_LIBS)) -f $(PNR_FILE_LIST) \
	  -o $(PNR_BUILD)/$*/eq/in/ref.v --findings $(PNR_BUILD)/$*/eq/findings.txt \
	  > $(PNR_BUILD)/$*/eq/ref.log 2>&1 \
	  || { echo "1 0" > $(PNR_BUILD)/$*/eq.status; tail -5 $(PNR_BUILD)/$*/eq/ref.log; exit 1; }
	@{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(PNR_PREFIX)_$*'"; \
	  echo "verilog_design2_top: '$(PNR_PREFIX)_$*'"; \
	  echo "liberty_files: [$(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(foreach lib,$(SYN_LIB_FILES) $(SYN_MACRO_LIBS),'$(abspath $(lib))'))]"; \
	  echo "mode: replace"; \
	  $(if $(filter $*,$(PNR_EQ_RESET_UNITS)),echo "reset: {rst_n: 0}"; echo "reset_cycles: 2";) \
	  $(if $(filter $*,$(PNR_EQ_HINT_UNITS)),echo "hints: ['in/st']";) \
	  echo "golden_x: $(if $(filter $*,$(PNR_EQ_XCARE_UNITS)),dont_care,free)"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	  echo "threads: $(NPROC)"; \
	  echo "report_json: report.json"; \
	  echo "log_file: eq.log"; \
	} > $(PNR_BUILD)/$*/eq/job.yaml
	@start=$$(date +%s); rc=0; \
	( cd $$(realpath $(PNR_BUILD)/$*/eq) && $(PNR_EQ) --config job.yaml > eq.out 2>&1 ) || rc=$$?; \
	echo "$$rc $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/$*/eq.status; \
	grep -h "Verdict" $(PNR_BUILD)/$*/eq/eq.out | sed 's/^.*Verdict/  verdict/' | cut -c1-100; \
	[ $$rc = 0 ] || { echo "equivalence of $* failed (exit $$rc)"; exit 1; }

# ----------------------------------------------------------------------------
# Netlist tests
# ----------------------------------------------------------------------------
# Both runs start every register of the block netlist at x. The top-level
# test must pass, and the reset test must see every control output known.
pnr-gls:
	@test -s $(PNR_BUILD)/block/syn/$(PNR_TOP).v || { echo "no block netlist, run make pnr-synth"; exit 1; }
	@mkdir -p $(PNR_BUILD)/gls
	@rm -f $(PNR_BUILD)/gls/*.status
	@echo "netlist test $(PNR_TEST), seed $(PNR_SEED)"
	@start=$$(date +%s); rc=0; \
	$(pnr_sim) -f $(PNR_TB_LIST) $(PNR_MODEL_C) -I $(PNR_MODEL_INC) --top tb --seed $(PNR_SEED) \
	  +TEST=$(PNR_TEST) +SEED=$(PNR_SEED) > $(PNR_BUILD)/gls/$(PNR_TEST).log 2>&1 || rc=$$?; \
	grep -q "^TEST PASSED $(PNR_TEST)" $(PNR_BUILD)/gls/$(PNR_TEST).log || [ $$rc != 0 ] || rc=2; \
	echo "$$rc $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/gls/test.status; \
	tail -3 $(PNR_BUILD)/gls/$(PNR_TEST).log
	@echo "netlist reset test"
	@start=$$(date +%s); rc=0; \
	$(pnr_sim) $(PNR_RESET_TB) --top $(PNR_RESET_TOP) > $(PNR_BUILD)/gls/reset.log 2>&1 || rc=$$?; \
	grep -q "^RESET CHECK PASSED" $(PNR_BUILD)/gls/reset.log || [ $$rc != 0 ] || rc=2; \
	echo "$$rc $$(( $$(date +%s) - start ))" > $(PNR_BUILD)/gls/reset.status; \
	tail -3 $(PNR_BUILD)/gls/reset.log

# ----------------------------------------------------------------------------
# Check and results
# ----------------------------------------------------------------------------
# A unit passes with its layout and report run, no unrouted net, no router
# violation (no marker and an empty violation report), setup, hold, recovery
# and removal slack of 0 or more at WC and BC, and an equivalence exit of 0.
# Any missing figure fails it. The reset columns give the worse corner.
pnr-check:
	@{ \
	  echo "Layout on ASAP7 RVT, corners WC (SS 0.63 V 100 C) and BC (FF 0.77 V 25 C), clock 1739 ps"; \
	  echo "Every unit laid out alone; measured by make $(PNR_TARGET)"; \
	  echo "Size full: $(PNR_FULL_DEFINES); size l2t4: $(PNR_REDUCED_DEFINES)"; \
	  echo; \
	  printf "%-13s %5s %7s %8s %9s %9s %9s %9s %9s %9s %5s %13s %5s %7s %7s %s\n" \
	    unit size cells area_um2 wc_setup wc_hold bc_setup bc_hold recovery removal drc routed_nets \
	    eq layout_s eq_s verdict; \
	} > $(PNR_BUILD)/results.txt
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  dir=$(PNR_BUILD)/$$unit; report=$$dir/route_report.txt; \
	  drc_file=$$dir/flow/reports/asap7/$$unit/base/5_route_drc.rpt; \
	  layout_rc=missing; layout_s=-; eq_rc=missing; eq_s=-; \
	  [ ! -s $$dir/layout.status ] || read layout_rc layout_s < $$dir/layout.status; \
	  [ ! -s $$dir/eq.status ] || read eq_rc eq_s < $$dir/eq.status; \
	  figure() { awk -v key="$$1" '$$1 == key { print $$2; found = 1 } END { if (!found) print "missing" }' $$report 2>/dev/null || echo missing; }; \
	  slack() { awk -v corner="$$1" -v check="$$2" '$$1 == "slack" && $$2 == corner && $$3 == check { print $$4; found = 1 } END { if (!found) print "missing" }' $$report 2>/dev/null || echo missing; }; \
	  cells=$$(figure cells); area=$$(figure area_um2); nets=$$(figure signal_nets); \
	  unrouted=$$(figure unrouted_nets); drc=$$(figure drc_markers); \
	  wc_setup=$$(slack WC setup); wc_hold=$$(slack WC hold); \
	  bc_setup=$$(slack BC setup); bc_hold=$$(slack BC hold); \
	  wc_recovery=$$(slack WC recovery); wc_removal=$$(slack WC removal); \
	  bc_recovery=$$(slack BC recovery); bc_removal=$$(slack BC removal); \
	  worse() { awk -v a="$$1" -v b="$$2" 'BEGIN { if (a !~ /^-?[0-9.]+$$/) print a; \
	    else if (b !~ /^-?[0-9.]+$$/) print b; else print (a + 0 < b + 0) ? a : b }'; }; \
	  recovery=$$(worse $$wc_recovery $$bc_recovery); removal=$$(worse $$wc_removal $$bc_removal); \
	  reasons=""; \
	  [ "$$layout_rc" = 0 ] || reasons="$$reasons layout($$layout_rc)"; \
	  [ "$$unrouted" = 0 ] || reasons="$$reasons unrouted($$unrouted)"; \
	  [ "$$drc" = 0 ] || reasons="$$reasons drc($$drc)"; \
	  if [ ! -f $$drc_file ]; then reasons="$$reasons no_drc_report"; \
	  elif [ -s $$drc_file ]; then reasons="$$reasons drc_report_not_empty"; fi; \
	  met() { awk -v slack="$$1" 'BEGIN { exit !(slack ~ /^-?[0-9.]+$$/ && slack + 0 >= 0) }'; }; \
	  for value in $$wc_setup $$wc_hold $$bc_setup $$bc_hold; do \
	    met $$value || { reasons="$$reasons slack"; break; }; \
	  done; \
	  for value in $$recovery $$removal; do \
	    met $$value || { reasons="$$reasons reset"; break; }; \
	  done; \
	  [ "$$eq_rc" = 0 ] || reasons="$$reasons eq($$eq_rc)"; \
	  verdict=pass; [ -z "$$reasons" ] || { verdict="FAIL:$$reasons"; failed=1; }; \
	  routed=missing; \
	  if [ "$$nets" != missing ] && [ "$$unrouted" != missing ]; then routed="$$((nets - unrouted))/$$nets"; fi; \
	  case " $(PNR_REDUCED_UNITS) " in *" $$unit "*) size=l2t4 ;; *) size=full ;; esac; \
	  printf "%-13s %5s %7s %8s %9s %9s %9s %9s %9s %9s %5s %13s %5s %7s %7s %s\n" \
	    $$unit $$size $$cells $$area $$wc_setup $$wc_hold $$bc_setup $$bc_hold $$recovery $$removal $$drc \
	    $$routed \
	    $$( [ "$$eq_rc" = 0 ] && echo pass || echo "exit_$$eq_rc" ) $$layout_s $$eq_s "$$verdict" \
	    >> $(PNR_BUILD)/results.txt; \
	done; \
	echo >> $(PNR_BUILD)/results.txt; \
	for run in test reset; do \
	  rc=missing; seconds=-; \
	  [ ! -s $(PNR_BUILD)/gls/$$run.status ] || read rc seconds < $(PNR_BUILD)/gls/$$run.status; \
	  name=$$run; [ $$run = test ] && name="top-level test $(PNR_TEST), seed $(PNR_SEED)"; \
	  [ $$run = reset ] && name="reset from x, control outputs known"; \
	  verdict=pass; [ "$$rc" = 0 ] || { verdict="FAIL (exit $$rc)"; failed=1; }; \
	  [ $(PNR_NETLIST_TESTS) = 1 ] || { verdict="FAIL (not built)"; failed=1; }; \
	  printf "Block netlist, %-40s %s, %s s\n" "$$name:" "$$verdict" $$seconds >> $(PNR_BUILD)/results.txt; \
	done; \
	block=$$(awk '{ print $$2 }' $(PNR_BUILD)/block/syn/summary.txt 2>/dev/null); \
	[ $(PNR_NETLIST_TESTS) = 0 ] || echo "Block netlist cells, size l2t4: $${block:-missing}" >> $(PNR_BUILD)/results.txt; \
	cat $(PNR_BUILD)/results.txt; \
	[ $$failed = 0 ] || { echo "make pnr failed"; exit 1; }
