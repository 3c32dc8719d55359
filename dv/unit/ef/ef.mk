# ============================================================================
# ef.mk : error former and monitor unit test
# ============================================================================

EF_ROOT  ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
EF_BUILD ?= $(EF_ROOT)/build/ef
EF_LINES ?= 16 8 4 2
EF_SEEDS ?= 1 2 3

EF_RTL := \
  $(EF_ROOT)/rtl/cwk_vce_pkg.sv \
  $(EF_ROOT)/rtl/cwk_vce_ef_pilot.sv \
  $(EF_ROOT)/rtl/cwk_vce_error_former.sv \
  $(EF_ROOT)/rtl/cwk_vce_mon_gate.sv \
  $(EF_ROOT)/rtl/cwk_vce_mon_collapse.sv \
  $(EF_ROOT)/rtl/cwk_vce_monitor.sv \
  $(EF_ROOT)/rtl/chk/cwk_vce_error_former_chk.sv \
  $(EF_ROOT)/rtl/chk/cwk_vce_monitor_chk.sv

EF_TB     := $(EF_ROOT)/dv/unit/ef/tb_ef.sv
EF_CASES  := $(EF_ROOT)/dv/unit/ef/tb_ef_directed.svh
EF_VLT    := $(EF_ROOT)/dv/unit/ef/lint.vlt
EF_VFLAGS := --binary --timing --timescale 1ns/100ps --assert -Wall --x-initial unique --x-assign unique -j 2 -CFLAGS -O0 \
             -I$(EF_ROOT)/dv/unit/ef

.PHONY: ef-lint ef-test ef-format

EF_FORMAT_FLAGS := \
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

# ----------------------------------------------------------------------------
# Formatting of the unit's own sources
# ----------------------------------------------------------------------------
ef-format:
	verible-verilog-format $(EF_FORMAT_FLAGS) --inplace $(filter-out %_pkg.sv,$(EF_RTL)) $(EF_TB) $(EF_CASES)

# ----------------------------------------------------------------------------
# Lint of both units in every line count
# ----------------------------------------------------------------------------
ef-lint:
	@for n in $(EF_LINES); do \
	  for top in cwk_vce_error_former cwk_vce_monitor; do \
	    verilator --lint-only -Wall +define+CWK_VCE_NUM_LINES=$$n $(EF_VLT) $(EF_RTL) \
	      --top-module $$top || exit 1; \
	    slang -q +define+CWK_VCE_NUM_LINES=$$n $(EF_RTL) --top $$top || exit 1; \
	  done; \
	done
	@echo "ef-lint: clean for lines $(EF_LINES)"

# ----------------------------------------------------------------------------
# Testbench per line count, each seed from a random start state
# ----------------------------------------------------------------------------
$(EF_BUILD)/l%/tb_ef: $(EF_RTL) $(EF_TB) $(EF_CASES) $(EF_VLT)
	@mkdir -p $(EF_BUILD)
	verilator $(EF_VFLAGS) +define+CWK_VCE_NUM_LINES=$* $(EF_VLT) $(EF_RTL) $(EF_TB) \
	  --top-module tb_ef -Mdir $(EF_BUILD)/l$* -o tb_ef > $(EF_BUILD)/l$*.build.log

ef-test: $(foreach n,$(EF_LINES),$(EF_BUILD)/l$(n)/tb_ef)
	@for n in $(EF_LINES); do \
	  for s in $(EF_SEEDS); do \
	    $(EF_BUILD)/l$$n/tb_ef +seed=$$s +verilator+rand+reset+2 \
	      +verilator+seed+$$s > $(EF_BUILD)/l$$n.s$$s.log 2>&1; \
	    rc=$$?; grep "^tb_ef:" $(EF_BUILD)/l$$n.s$$s.log; \
	    [ $$rc -eq 0 ] && grep -q "tb_ef: PASS" $(EF_BUILD)/l$$n.s$$s.log \
	      || { tail -n 20 $(EF_BUILD)/l$$n.s$$s.log; exit 1; }; \
	  done; \
	done
