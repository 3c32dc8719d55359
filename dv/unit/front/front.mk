# ============================================================================
# front.mk : ingress, equalizer and egress unit tests and lint
# ============================================================================
# Run from the repository root, alone or from the top Makefile:
#   make -f dv/unit/front/front.mk front-test front-lint

FRONT_DIR   ?= dv/unit/front
FRONT_BUILD ?= build/front
FRONT_SEEDS ?= 1 2 3
FRONT_FILES := $(shell cat $(FRONT_DIR)/tb_front.f)
FRONT_RTL   := $(filter rtl/%,$(FRONT_FILES)) rtl/cwk_reset_sync.sv rtl/cwk_ram_1r1w.sv
FRONT_TOPS  := cwk_vce_ingress cwk_vce_feq cwk_vce_egress cwk_reset_sync cwk_ram_1r1w

# builds: lines and largest tone count
FRONT_BUILDS     := l16 l8 l2 l4t4
FRONT_LINES_l16  := 16
FRONT_TONES_l16  := 2048
FRONT_LINES_l8   := 8
FRONT_TONES_l8   := 2048
FRONT_LINES_l2   := 2
FRONT_TONES_l2   := 2048
FRONT_LINES_l4t4 := 4
FRONT_TONES_l4t4 := 4

FRONT_VFLAGS := --binary --timing --assert -Wall --timescale 1ns/1ps \
                --x-initial unique --x-assign unique -O1

.PHONY: front-test front-lint front-primitives-test $(FRONT_BUILDS:%=front-test-%)

front-test: front-primitives-test $(FRONT_BUILDS:%=front-test-%)

$(FRONT_BUILDS:%=front-test-%): front-test-%:
	@mkdir -p $(FRONT_BUILD)
	verilator $(FRONT_VFLAGS) --top-module tb_front \
	  +define+CWK_VCE_NUM_LINES=$(FRONT_LINES_$*) +define+CWK_VCE_MAX_TONES=$(FRONT_TONES_$*) \
	  --Mdir $(FRONT_BUILD)/$* -o tb_front $(FRONT_DIR)/lint.vlt $(FRONT_FILES) \
	  > $(FRONT_BUILD)/$*.build.log 2>&1 || (cat $(FRONT_BUILD)/$*.build.log; exit 1)
	@for seed in $(FRONT_SEEDS); do \
	  log=$(FRONT_BUILD)/$*.seed$$seed.log; \
	  $(FRONT_BUILD)/$*/tb_front +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed > $$log 2>&1; rc=$$?; \
	  grep -E "latency|^PASS|^FAIL" $$log; \
	  grep -q "^PASS tb_front" $$log && [ $$rc -eq 0 ] && ! grep -q "%Error" $$log \
	    || { echo "front $* seed $$seed FAILED"; tail -20 $$log; exit 1; }; \
	done

front-primitives-test:
	@mkdir -p $(FRONT_BUILD)
	verilator $(FRONT_VFLAGS) --top-module tb_round_sat --Mdir $(FRONT_BUILD)/prim -o tb_round_sat \
	  $(FRONT_DIR)/lint.vlt rtl/cwk_round_sat.sv rtl/cwk_cmul.sv $(FRONT_DIR)/tb_round_sat.sv \
	  > $(FRONT_BUILD)/prim.build.log 2>&1 || (cat $(FRONT_BUILD)/prim.build.log; exit 1)
	@$(FRONT_BUILD)/prim/tb_round_sat +verilator+rand+reset+2 > $(FRONT_BUILD)/prim.log 2>&1; rc=$$?; \
	  grep "PASS\|FAIL" $(FRONT_BUILD)/prim.log; \
	  grep -q "^PASS tb_round_sat" $(FRONT_BUILD)/prim.log && [ $$rc -eq 0 ] \
	    || { tail -20 $(FRONT_BUILD)/prim.log; exit 1; }

front-lint:
	@for lines in 16 8 4 2; do \
	  for top in $(FRONT_TOPS); do \
	    echo "lint: $$top, $$lines lines"; \
	    verilator --lint-only -Wall $(FRONT_DIR)/lint.vlt --top-module $$top \
	      +define+CWK_VCE_NUM_LINES=$$lines $(FRONT_RTL) || exit 1; \
	    slang -q --top $$top -DCWK_VCE_NUM_LINES=$$lines $(FRONT_RTL) || exit 1; \
	  done; \
	done
	@echo "lint: front testbenches"
	@verilator --lint-only -Wall --timing --timescale 1ns/1ps $(FRONT_DIR)/lint.vlt \
	  --top-module tb_front $(FRONT_FILES)
	@slang -q --timescale 1ns/1ps --top tb_front $(FRONT_FILES)
	@verilator --lint-only -Wall --timing --timescale 1ns/1ps $(FRONT_DIR)/lint.vlt \
	  --top-module tb_round_sat rtl/cwk_round_sat.sv rtl/cwk_cmul.sv $(FRONT_DIR)/tb_round_sat.sv
	@slang -q --timescale 1ns/1ps --top tb_round_sat rtl/cwk_round_sat.sv rtl/cwk_cmul.sv \
	  $(FRONT_DIR)/tb_round_sat.sv
