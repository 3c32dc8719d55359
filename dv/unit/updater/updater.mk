# ============================================================================
# updater.mk : updater unit lint and test
# ============================================================================

UPD_ROOT  ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
UPD_BUILD ?= $(UPD_ROOT)/build/upd
UPD_SEEDS ?= 1 2 3

UPD_FILES := $(addprefix $(UPD_ROOT)/,$(shell cat $(UPD_ROOT)/dv/unit/updater/updater.f))
UPD_RTL   := $(filter $(UPD_ROOT)/rtl/%,$(UPD_FILES))
UPD_VLT   := $(UPD_ROOT)/dv/unit/updater/lint.vlt

UPD_VFLAGS := --binary --timing --timescale 1ns/1ps --assert -Wall \
              --x-initial unique --x-assign unique -j 2 -CFLAGS -O0

# builds as lines.tones.feq_track.join, with the passes each seed runs
UPD_BUILDS  := 16.2048.1.1 2.2048.1.1 2.4.1.1 16.2048.0.0 2.4.0.0
UPD_PASSES  := +passes=24

UPD_FORMAT_FLAGS := \
  --column_limit=100 \
  --port_declarations_indentation=indent \
  --formal_parameters_indentation=indent \
  --named_parameter_indentation=indent \
  --named_port_indentation=indent \
  --assignment_statement_alignment=align \
  --port_declarations_alignment=align \
  --named_port_alignment=align \
  --module_net_variable_alignment=align \
  --formal_parameters_alignment=align \
  --named_parameter_alignment=align \
  --case_items_alignment=align \
  --struct_union_members_alignment=align \
  --enum_assignment_statement_alignment=align

upd_lines = $(word 1,$(subst ., ,$(1)))
upd_tones = $(word 2,$(subst ., ,$(1)))
upd_feq   = $(word 3,$(subst ., ,$(1)))
# a build named by three fields has the joining estimator as FEQ tracking
upd_join  = $(or $(word 4,$(subst ., ,$(1))),$(word 3,$(subst ., ,$(1))))

.PHONY: upd-lint upd-test upd-format

# ----------------------------------------------------------------------------
# Formatting of the unit's own sources
# ----------------------------------------------------------------------------
upd-format:
	verible-verilog-format $(UPD_FORMAT_FLAGS) --inplace \
	  $(filter-out %_pkg.sv %_1r1w.sv %/cwk_cmul.sv,$(UPD_FILES))

# ----------------------------------------------------------------------------
# Lint of the updater at 16 and 2 lines, in the default and minimal builds
# ----------------------------------------------------------------------------
upd-lint:
	@for n in 16 2; do for f in 1 0; do \
	  defs="+define+CWK_VCE_NUM_LINES=$$n +define+CWK_VCE_FEQ_TRACK_EN=$$f +define+CWK_VCE_JOIN_EN=$$f"; \
	  verilator --lint-only -Wall $$defs $(UPD_VLT) $(UPD_RTL) \
	    --top-module cwk_vce_updater || exit 1; \
	  slang -q $$defs $(UPD_RTL) --top cwk_vce_updater || exit 1; \
	done; done
	@echo "upd-lint: clean for lines 16 and 2, default and minimal builds"

# ----------------------------------------------------------------------------
# Testbench per build, each seed from a random start state
# ----------------------------------------------------------------------------
# The first seed of each build also runs one pass over every tone with the
# loaded slot pattern, which measures the pass length.
$(UPD_BUILD)/%/tb_updater: $(UPD_FILES) $(UPD_VLT)
	@mkdir -p $(UPD_BUILD)/$*
	verilator $(UPD_VFLAGS) $(UPD_VLT) \
	  +define+CWK_VCE_NUM_LINES=$(call upd_lines,$*) \
	  +define+CWK_VCE_MAX_TONES=$(call upd_tones,$*) \
	  +define+CWK_VCE_FEQ_TRACK_EN=$(call upd_feq,$*) \
	  +define+CWK_VCE_JOIN_EN=$(call upd_join,$*) \
	  $(UPD_FILES) --top-module tb_updater -Mdir $(UPD_BUILD)/$* -o tb_updater \
	  > $(UPD_BUILD)/$*.build.log 2>&1 || (cat $(UPD_BUILD)/$*.build.log; exit 1)

upd-test: $(foreach b,$(UPD_BUILDS),$(UPD_BUILD)/$(b)/tb_updater)
	@for b in $(UPD_BUILDS); do \
	  full=+full_pass; \
	  for s in $(UPD_SEEDS); do \
	    $(UPD_BUILD)/$$b/tb_updater +seed=$$s $(UPD_PASSES) $$full +verilator+rand+reset+2 \
	      +verilator+seed+$$s > $(UPD_BUILD)/$$b.s$$s.log 2>&1; \
	    rc=$$?; grep -h "^updater test\|^full pass\|^full fold\|^fold passes\|^taps tracked\|^join sums" $(UPD_BUILD)/$$b.s$$s.log; \
	    [ $$rc -eq 0 ] && grep -q "updater test PASSED" $(UPD_BUILD)/$$b.s$$s.log \
	      || { tail -n 20 $(UPD_BUILD)/$$b.s$$s.log; exit 1; }; \
	    full=; \
	  done; \
	done
