# ============================================================================
# counters.mk : block counter unit test
# ============================================================================
# Run from the repository root, alone or from the top Makefile:
#   make -f dv/unit/counters/counters.mk counters-test counters-lint
# counters-wrap-full runs every counter through 2^32 by increments alone and
# takes about half an hour, so it is left out of the test target.

COUNTERS_DIR   ?= dv/unit/counters
COUNTERS_BUILD ?= build/counters
COUNTERS_SEEDS ?= 1 2 3

COUNTERS_RTL := rtl/cwk_vce_pkg.sv rtl/cwk_vce_regs_counters.sv
COUNTERS_TB  := $(COUNTERS_DIR)/tb_counters.sv
COUNTERS_VLT := $(COUNTERS_DIR)/lint.vlt

COUNTERS_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/1ps \
                   --x-initial unique --x-assign unique -O3 -j 2

.PHONY: counters-test counters-lint counters-wrap-full counters-format

# ----------------------------------------------------------------------------
# Testbench, each seed from a random start state
# ----------------------------------------------------------------------------
$(COUNTERS_BUILD)/tb_counters: $(COUNTERS_RTL) $(COUNTERS_TB) $(COUNTERS_VLT)
	@rm -rf $(COUNTERS_BUILD)/obj && mkdir -p $(COUNTERS_BUILD)
	verilator $(COUNTERS_VFLAGS) --top-module tb_counters --Mdir $(COUNTERS_BUILD)/obj \
	  -o tb_counters $(COUNTERS_VLT) $(COUNTERS_RTL) $(COUNTERS_TB) \
	  > $(COUNTERS_BUILD)/build.log 2>&1 || (cat $(COUNTERS_BUILD)/build.log; exit 1)
	@cp $(COUNTERS_BUILD)/obj/tb_counters $@

counters-test: $(COUNTERS_BUILD)/tb_counters
	@for seed in $(COUNTERS_SEEDS); do \
	  $(COUNTERS_BUILD)/tb_counters +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $(COUNTERS_BUILD)/seed$$seed.log 2>&1; rc=$$?; \
	  grep "^tb_counters:" $(COUNTERS_BUILD)/seed$$seed.log; \
	  [ $$rc -eq 0 ] && grep -q "^tb_counters: PASS$$" $(COUNTERS_BUILD)/seed$$seed.log \
	    || { echo "counters seed $$seed FAILED"; tail -20 $(COUNTERS_BUILD)/seed$$seed.log; exit 1; }; \
	done

counters-wrap-full: $(COUNTERS_BUILD)/tb_counters
	@$(COUNTERS_BUILD)/tb_counters +seed=1 +WRAP_FULL > $(COUNTERS_BUILD)/wrap_full.log 2>&1; rc=$$?; \
	  grep "^tb_counters:" $(COUNTERS_BUILD)/wrap_full.log; \
	  [ $$rc -eq 0 ] && grep -q "^tb_counters: PASS$$" $(COUNTERS_BUILD)/wrap_full.log

# ----------------------------------------------------------------------------
# Lint and formatting
# ----------------------------------------------------------------------------
counters-lint:
	verilator --lint-only -Wall --timing $(COUNTERS_VLT) $(COUNTERS_RTL) $(COUNTERS_TB) \
	  --top-module tb_counters
	slang -q --timescale 1ns/1ps $(COUNTERS_RTL) $(COUNTERS_TB) --top tb_counters

counters-format:
	verible-verilog-format --inplace --column_limit=100 --port_declarations_alignment=align \
	  --named_port_alignment=align --module_net_variable_alignment=align \
	  --assignment_statement_alignment=align --case_items_alignment=align $(COUNTERS_TB)
