# ============================================================================
# ctrl.mk : register unit and line controller test and lint
# ============================================================================
# Run from the repository root, alone or from the top Makefile:
#   make -f dv/unit/ctrl/ctrl.mk ctrl-test ctrl-lint

CTRL_DIR   ?= dv/unit/ctrl
CTRL_BUILD ?= build/ctrl
CTRL_SEEDS ?= 1 2 3
CTRL_FILES := $(shell grep -v '^//' $(CTRL_DIR)/files.f)
CTRL_RTL   := $(filter-out rtl/chk/%,$(filter rtl/%,$(CTRL_FILES)))
CTRL_CHK   := $(filter rtl/chk/%,$(CTRL_FILES))

# builds: the shipped default and minimal builds, and two reduced sizes
CTRL_BUILDS         := default min l4t64 l2t4
CTRL_DEFINES_default :=
CTRL_DEFINES_min     := +define+CWK_VCE_JOIN_EN=0 +define+CWK_VCE_FEQ_TRACK_EN=0
CTRL_DEFINES_l4t64   := +define+CWK_VCE_NUM_LINES=4 +define+CWK_VCE_MAX_TONES=64
CTRL_DEFINES_l2t4    := +define+CWK_VCE_NUM_LINES=2 +define+CWK_VCE_MAX_TONES=4

CTRL_VFLAGS := --binary --timing --assert -Wall -Wno-fatal --timescale 1ns/1ps \
               --x-initial unique --x-assign unique -O1 -j 2 -CFLAGS -O0 -I$(CTRL_DIR)

CTRL_FORMAT_FLAGS := \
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

.PHONY: ctrl-test ctrl-lint ctrl-format $(CTRL_BUILDS:%=ctrl-test-%)

# ----------------------------------------------------------------------------
# Testbench per build, each seed from a random start state
# ----------------------------------------------------------------------------
ctrl-test: $(CTRL_BUILDS:%=ctrl-test-%)

$(CTRL_BUILDS:%=ctrl-test-%): ctrl-test-%:
	@rm -rf $(CTRL_BUILD)/$* && mkdir -p $(CTRL_BUILD)
	verilator $(CTRL_VFLAGS) $(CTRL_DEFINES_$*) --top-module tb_cwk_vce_ctrl \
	  --Mdir $(CTRL_BUILD)/$* -o tb $(CTRL_DIR)/lint.vlt $(CTRL_FILES) \
	  > $(CTRL_BUILD)/$*.build.log 2>&1 || (cat $(CTRL_BUILD)/$*.build.log; exit 1)
	@for seed in $(CTRL_SEEDS); do \
	  $(CTRL_BUILD)/$*/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    > $(CTRL_BUILD)/$*.seed$$seed.log 2>&1; rc=$$?; \
	  grep "checks" $(CTRL_BUILD)/$*.seed$$seed.log; \
	  grep -q "^tb_cwk_vce_ctrl PASSED$$" $(CTRL_BUILD)/$*.seed$$seed.log && [ $$rc -eq 0 ] \
	    || { echo "ctrl $* seed $$seed FAILED"; tail -20 $(CTRL_BUILD)/$*.seed$$seed.log; exit 1; }; \
	  echo "ctrl $* seed $$seed passed"; \
	done

# ----------------------------------------------------------------------------
# Lint of both units in every build
# ----------------------------------------------------------------------------
ctrl-lint:
	@for build in $(CTRL_BUILDS); do \
	  case $$build in \
	    default) defines="" ;; \
	    min)     defines="+define+CWK_VCE_JOIN_EN=0 +define+CWK_VCE_FEQ_TRACK_EN=0" ;; \
	    l4t64)   defines="+define+CWK_VCE_NUM_LINES=4 +define+CWK_VCE_MAX_TONES=64" ;; \
	    l2t4)    defines="+define+CWK_VCE_NUM_LINES=2 +define+CWK_VCE_MAX_TONES=4" ;; \
	  esac; \
	  for top in cwk_vce_regs cwk_vce_line_ctrl; do \
	    echo "lint: $$top, $$build build"; \
	    verilator --lint-only -Wall $$defines $(CTRL_DIR)/lint.vlt $(CTRL_RTL) $(CTRL_CHK) \
	      --top-module $$top || exit 1; \
	    slang -q $$defines $(CTRL_RTL) $(CTRL_CHK) --top $$top || exit 1; \
	  done; \
	done
	@echo "lint: ctrl testbench"
	@verilator --lint-only -Wall --timing --timescale 1ns/1ps -I$(CTRL_DIR) $(CTRL_DIR)/lint.vlt \
	  $(CTRL_FILES) --top-module tb_cwk_vce_ctrl
	@slang -q --timescale 1ns/1ps -I $(CTRL_DIR) $(CTRL_FILES) --top tb_cwk_vce_ctrl

# ----------------------------------------------------------------------------
# Formatting of the units' own sources
# ----------------------------------------------------------------------------
ctrl-format:
	verible-verilog-format $(CTRL_FORMAT_FLAGS) --inplace $(filter-out %_pkg.sv,$(CTRL_RTL)) \
	  $(CTRL_CHK) $(CTRL_DIR)/tb_cwk_vce_ctrl.sv $(CTRL_DIR)/tb_cwk_vce_ctrl_tests.svh
