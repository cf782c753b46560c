# Halstead-LLC build and test entry points

SHELL := /bin/bash
ROOT  := $(abspath .)
BUILD := $(ROOT)/build

include tools/flow.mk
include tools/pnr.mk

RTL_F      := rtl/hs_llc.f
TB_F       := dv/tb.f
TEST_LIST  := dv/tests.list
TEST_LIST_PNR := dv/tests_pnr.list
REGRESS_LIST := dv/regress.list
REGRESS_LIST_PNR := dv/regress_pnr.list

# Jobs at once in test, mutants, coverage and formal; each job runs on one core
JOBS ?= $(shell nproc)

.PHONY: all ci ci-checks ci-sequence coverage-build coverage-runs lint test regress elab mutants coverage formal formal-runs force model gen synth synth-unit pnr pnr-synth eqcheck eqcheck-modules eqcheck-routed layout-netlist gatesim xstart clean

all: ci

# The proofs and the coverage build run beside the other checks, which keep
# their order, because the longest proof and the build's first half each hold
# one thread for minutes. The checks run at a lower priority, so that the
# proofs' time limits hold on a loaded machine.
ci:
	@$(MAKE) --no-print-directory -j2 formal ci-checks

ci-checks: gen
	@nice -n 5 $(MAKE) --no-print-directory -j2 coverage-build ci-sequence
	@nice -n 5 $(MAKE) --no-print-directory coverage-runs

ci-sequence:
	@$(MAKE) --no-print-directory -j1 lint test elab mutants

# Lint: Verilator -Wall and slang on each shipped build, all six at once
LINT_BUILDS := hs_llc hs_llc_pnr hs_llc_formal

lint:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix lint-verilator-,$(LINT_BUILDS)) \
	  $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-%: force
	@verilator --lint-only -Wall -DHS_NO_ASSERT rtl/lint.vlt -f rtl/$*.f --top-module hs_llc
	@echo "lint: verilator rtl/$*.f"

lint-slang-%: force
	@slang -q -f rtl/$*.f --top hs_llc
	@echo "lint: slang rtl/$*.f"

# Elaboration: synthesis reads the whole design
elab:
	@mkdir -p $(BUILD)/elab
	@$(call elab_run,$(RTL_F),hs_llc,$(BUILD)/elab) || { tail -40 $(BUILD)/elab/elab.log; exit 1; }
	@echo "elab: hs_llc read with no latch, loop, undriven or multiply driven net"

# Mutants: every row of dv/mutants/mutants.tsv, each planted in a copy of the
# RTL and run against its catching test
mutants:
	@MUTANT_JOBS=$(JOBS) dv/mutants/run.sh

# Coverage: line and branch figures of rtl/ over every test, and the test
# plan's cover points
coverage: gen
	@JOBS=$(JOBS) dv/coverage/run.sh $(BUILD)/coverage $(GEN)

coverage-build coverage-runs: gen
	@JOBS=$(JOBS) dv/coverage/run.sh $(BUILD)/coverage $(GEN) $(subst coverage-,,$@)

# Formal proofs on the proof build: every task must end in PASS. A task fails
# when one of its processes has used its limit of processor time in seconds,
# a limit that holds alike on an idle and on a loaded machine, or when it is
# still running after FORMAL_WALL seconds, which only catches a hang. Each
# limit is at least three times the longest processor time seen for the task
# (see doc/formal.rst) and at least two minutes. The longest tasks start first.
FORMAL_WALL ?= 3600
FORMAL_RUNS := tag.bmc tag.lines tag.prove evict.bound evict.prove tag.cover mshr.holds mshr.prove \
  mshr.cover mshr.steps steal.prove steal.cover tag.rows repl.prove repl.cover evict.cover ingress.cover \
  ingress.prove ingress.read_prove ingress.read_cover mshr.ages order.prove

FORMAL_LIMIT.tag.bmc     := 1500
FORMAL_LIMIT.tag.cover   := 450
FORMAL_LIMIT.tag.prove   := 600
FORMAL_LIMIT.tag.rows    := 120
# Run by hand only: the bank queue's gap tasks take 12 to 31 minutes
FORMAL_LIMIT.tag.queue0_rules := 1800
FORMAL_LIMIT.tag.queue0       := 5600
FORMAL_LIMIT.tag.queue0_age   := 300
FORMAL_LIMIT.tag.queue1_rules := 1800
FORMAL_LIMIT.tag.queue1       := 5600
FORMAL_LIMIT.tag.queue1_age   := 300
# Run by hand only: a directed bounded run that reaches the queue gap in a
# fixed cycle, which an RTL change of a cycle would move
FORMAL_LIMIT.tag.queue_case := 600
FORMAL_LIMIT.tag.lines   := 600
FORMAL_LIMIT.evict.bound := 300
FORMAL_LIMIT.evict.cover := 120
FORMAL_LIMIT.evict.prove := 120
FORMAL_LIMIT.ingress.prove := 120
FORMAL_LIMIT.ingress.cover := 120
FORMAL_LIMIT.ingress.read_prove := 420
FORMAL_LIMIT.ingress.read_cover := 120
FORMAL_LIMIT.mshr.prove  := 240
FORMAL_LIMIT.mshr.cover  := 600
FORMAL_LIMIT.mshr.steps  := 240
FORMAL_LIMIT.mshr.holds  := 600
FORMAL_LIMIT.mshr.ages   := 120
FORMAL_LIMIT.steal.prove := 120
FORMAL_LIMIT.steal.cover := 120
FORMAL_LIMIT.repl.prove  := 120
FORMAL_LIMIT.repl.cover  := 120
FORMAL_LIMIT.order.prove := 150

formal:
	@$(MAKE) --no-print-directory -j$(JOBS) formal-runs

formal-runs: $(addprefix formal-,$(FORMAL_RUNS))
	@echo "formal: $(words $(FORMAL_RUNS)) tasks passed"

formal-%: force
	@mkdir -p $(BUILD)/formal
	@job=$(basename $*); task=$(subst .,,$(suffix $*)); dir=$(BUILD)/formal/$${job}_$${task}; \
	rm -rf $$dir; \
	( cd formal && ulimit -t $(FORMAL_LIMIT.$*) && TMPDIR=/tmp timeout $(FORMAL_WALL) sby -f $$job.sby -d $$dir $$task ) > $$dir.log 2>&1; \
	status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null); \
	if [ "$$status" = PASS ]; then echo "PASS formal $$job $$task"; \
	else echo "FAIL formal $$job $$task: $${status:-no status} ($$dir.log)"; exit 1; fi

# Pattern rules do not apply to phony targets, so each lint and proof run
# depends on this one
force:

# Register offsets for the testbenches, taken from the software header
GEN := $(BUILD)/gen
gen: $(GEN)/hs_llc_regs_hdr.svh

$(GEN)/hs_llc_regs_hdr.svh: sw/hs_llc_regs.h dv/unit/regs/regs_header_dump.c
	@mkdir -p $(GEN)
	gcc -O2 -Isw dv/unit/regs/regs_header_dump.c -o $(GEN)/regs_header_dump
	$(GEN)/regs_header_dump > $@

# Tests: unit testbenches, then the top-level lists of the full and the
# 256-set builds. Lines of a list are "name seed [known]"; a known-issue test
# runs and reports but does not fail. Each test is its own target, so they
# run in parallel, and each leaves one result line. A unit testbench runs on
# seed 1 as unit.NAME, and on each further seed of its own list
# (dv/unit/NAME/seeds, one a line) as unit.NAME.SEED. make regress runs all
# of make test and the further seeds and repeats of the regression lists.
RESULTS     := $(BUILD)/test/results
UNIT_TESTS  := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))
UNIT_SEEDS   = $(shell sed -e 's/\#.*//' dv/unit/$(1)/seeds 2>/dev/null | awk 'NF && $$1 != 1 { print $$1 }')
UNIT_RUNS   := $(foreach u,$(UNIT_TESTS),unit.$(u) $(addprefix unit.$(u).,$(call UNIT_SEEDS,$(u))))
LIST_IDS     = $(shell awk '!/^\#/ && NF { b = (FILENAME ~ /_pnr/) ? "pnr" : "full"; \
                 print b "." $$1 "." $$2 }' $(1))
LIST_TESTS  := $(call LIST_IDS,$(TEST_LIST) $(TEST_LIST_PNR))
ALL_RESULTS := $(addprefix $(RESULTS)/,$(UNIT_RUNS)) $(addprefix $(RESULTS)/,$(LIST_TESTS))
REGRESS_RESULTS := $(ALL_RESULTS) \
  $(addprefix $(RESULTS)/,$(call LIST_IDS,$(REGRESS_LIST) $(REGRESS_LIST_PNR)))

# check_results(RESULT FILES, SUMMARY)
define check_results
	@cat $(1) | sort -k1,1 -s > $(2); \
	pass=$$(grep -c '^PASS' $(2)); \
	fail=$$(grep -c '^FAIL' $(2)); \
	known=$$(grep -c '^KNOWN-ISSUE' $(2)); \
	grep -v '^PASS' $(2); \
	echo "known issues: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$((pass + known)) -eq $(words $(1)) ]
endef

test: gen
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(ALL_RESULTS)
	$(call check_results,$(ALL_RESULTS),$(BUILD)/test/summary.txt)

regress: gen
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(REGRESS_RESULTS)
	$(call check_results,$(REGRESS_RESULTS),$(BUILD)/test/regress.txt)

$(RESULTS)/unit.%:
	@id=$*; name=$${id%%.*}; seed=1; run=unit_$$name; \
	if [ "$$id" != "$$name" ]; then seed=$${id#*.}; run="unit_$$name seed $$seed"; fi; \
	log=$(BUILD)/test/unit_$$id.log; \
	if $(call unit_run,dv/unit/$$name/files.f,tb,$$seed,+incdir+$(GEN),$$log) && grep -q "^TEST PASSED" $$log; then \
	  echo "PASS $$run" | tee $@; \
	else echo "FAIL $$run ($$log)" | tee $@; fi

# One top-level test: full.NAME.SEED or pnr.NAME.SEED
define list_test
	@id=$(notdir $@); build=$${id%%.*}; rest=$${id#*.}; name=$${rest%.*}; seed=$${rest##*.}; \
	log=$(BUILD)/test/$$id.log; \
	if $(call sim_run,$(TB_F),tb,$$seed,+incdir+$(GEN) $(2) +TEST=$$name,$$log) && grep -q "^TEST PASSED" $$log; then \
	  echo "PASS $$name seed $$seed ($$build build)" | tee $@; \
	elif awk -v n=$$name -v s=$$seed '$$1 == n && $$2 == s && $$3 == "known" { k = 1 } END { exit !k }' $(1); then \
	  echo "KNOWN-ISSUE $$name seed $$seed ($$build build, $$log)" | tee $@; \
	else echo "FAIL $$name seed $$seed ($$build build, $$log)" | tee $@; fi
endef

$(RESULTS)/full.%:
	$(call list_test,$(TEST_LIST) $(REGRESS_LIST),)

$(RESULTS)/pnr.%:
	$(call list_test,$(TEST_LIST_PNR) $(REGRESS_LIST_PNR),+define+HS_CFG_PNR)

# Synthesis of the full slice, or of one module with UNIT=name. A unit run
# gives its ports a smaller share of the period, because they are inner nets
# of the slice.
synth:
	@$(call synth_run,$(RTL_F),hs_llc,$(BUILD)/synth/full,) || { tail -20 $(BUILD)/synth/full/synth.log; exit 1; }
	@cat $(BUILD)/synth/full/results.txt

synth-unit:
	@export HS_PORT_SHARE=0.15; $(call synth_run,$(RTL_F),$(UNIT),$(BUILD)/synth/$(UNIT),) || { tail -20 $(BUILD)/synth/$(UNIT)/synth.log; exit 1; }
	@cat $(BUILD)/synth/$(UNIT)/results.txt

# Release checks of the 256-set build, outside CI (tools/pnr.mk): synthesis
# and layout to the merged GDS, equivalence of the routed netlist to the
# RTL in two steps (doc/equivalence.rst), one top-level test with the
# synthesized netlist beside the RTL, and reset of the netlist from unknown
# registers
GATE_TEST := gate_paths
GATE_SEED := 1

pnr-synth:
	@$(pnr_synth) || { tail -20 $(PNR_BUILD)/synth/synth.log; exit 1; }
	@cat $(PNR_BUILD)/synth/results.txt

pnr: pnr-synth
	@start=$$(date +%s); $(pnr_layout) || { tail -30 $(PNR_BUILD)/flow.log; exit 1; }; \
	  echo "layout: $$(( ($$(date +%s) - start) / 60 )) minutes"
	@$(pnr_check)

eqcheck:
	@$(MAKE) --no-print-directory eqcheck-modules; one=$$?; \
	$(MAKE) --no-print-directory eqcheck-routed; two=$$?; \
	if $(eq_same_netlist); then same=0; else same=1; \
	  echo "FAIL no layout netlist, or the layout did not start from the netlist of step one"; fi; \
	[ $$one -eq 0 ] && [ $$two -eq 0 ] && [ $$same -eq 0 ]

eqcheck-modules:
	@mkdir -p $(EQ_DIR); if $(eq_modules); then tail -1 $(EQ_DIR)/modules.log; \
	else tail -25 $(EQ_DIR)/modules.log; echo "FAIL step one ($(EQ_DIR)/modules/summary.tsv)"; exit 1; fi

eqcheck-routed:
	@$(eq_registers) || { tail -5 $(EQ_DIR)/registers.log; echo "FAIL step two: no record of register changes"; exit 1; }
	@if $(eq_routed); then tail -1 $(EQ_DIR)/routed.log; \
	else tail -5 $(EQ_DIR)/routed.log; echo "FAIL step two ($(EQ_DIR)/routed.log)"; exit 1; fi

layout-netlist:
	@$(eq_netlist) || { tail -5 $(EQ_DIR)/layout.log; exit 1; }
	@echo "$(EQ_LAYOUT_NETLIST)"

gatesim: gen
	@$(gate_netlist)
	@log=$(PNR_BUILD)/gatesim.log; \
	if $(call gate_sim,$(GATE_TEST),$(GATE_SEED),$$log) && grep -q "^TEST PASSED" $$log; then \
	  grep "^gates:" $$log; echo "PASS $(GATE_TEST) seed $(GATE_SEED) on the synthesized netlist"; \
	else echo "FAIL $(GATE_TEST) seed $(GATE_SEED) on the synthesized netlist ($$log)"; exit 1; fi

xstart:
	@$(gate_netlist)
	@log=$(PNR_BUILD)/xstart.log; \
	if $(call xstart_sim,$$log) && grep -q "^TEST PASSED" $$log; then \
	  grep "^xstart:" $$log; \
	else echo "FAIL reset from unknown registers ($$log)"; exit 1; fi

# Murphi models of the line protocol, outside CI. Rumur fixes the verifier's
# thread count when it generates the C, so --threads goes to rumur. A model
# that runs past five minutes fails.
MODEL_BUILD := $(BUILD)/model
MODEL_RUN   := timeout 300

# model_check(name, source, deadlock mode)
define model_check
	rumur --threads 2 --deadlock-detection $(3) --output $(MODEL_BUILD)/$(1).c $(2) > /dev/null
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1).c -lpthread
	@$(MODEL_RUN) $(MODEL_BUILD)/$(1) > $(MODEL_BUILD)/$(1).log 2>&1 || { tail -40 $(MODEL_BUILD)/$(1).log; exit 1; }
	@grep -q "No error found" $(MODEL_BUILD)/$(1).log
	@echo "model: $(1) passed, $$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9]*s' $(MODEL_BUILD)/$(1).log)"
endef

# The pipeline model with its search bypass removed must still find the
# stale issue of the design review's first case, with an MSHR free that
# misses the append of its cycle, the lost target, with a replay slot that
# leaves out the targets in flight, a read outside the list, and with an OWT
# entry offered in the cycle of its B, a waiting MSHR that is never released.
model:
	@mkdir -p $(MODEL_BUILD)
	$(call model_check,hs_line_msg,model/hs_line_msg.m,stuck)
	$(call model_check,hs_line_pipe,model/hs_line_pipe.m,stuttering)
	@sed -E -e 's/^(  SEARCH_BYPASS +: )1;/\10;/' -e 's/^(  AW_BYPASS +: )1;/\10;/' \
	  model/hs_line_pipe.m > $(MODEL_BUILD)/hs_line_pipe_nobypass.m
	@grep -q "^  SEARCH_BYPASS : 0;" $(MODEL_BUILD)/hs_line_pipe_nobypass.m
	rumur --threads 2 --output $(MODEL_BUILD)/hs_line_pipe_nobypass.c $(MODEL_BUILD)/hs_line_pipe_nobypass.m > /dev/null
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/hs_line_pipe_nobypass $(MODEL_BUILD)/hs_line_pipe_nobypass.c -lpthread
	@! $(MODEL_RUN) $(MODEL_BUILD)/hs_line_pipe_nobypass > $(MODEL_BUILD)/hs_line_pipe_nobypass.log 2>&1
	@grep -q -E "request issued while an MSHR holds its line|appended to an MSHR that no longer holds its line" \
	  $(MODEL_BUILD)/hs_line_pipe_nobypass.log
	@echo "model: hs_line_pipe without the search bypass finds the stale issue"
	@sed -E 's/^(  FREE_SEES_APPEND +: )1;/\10;/' model/hs_line_pipe.m > $(MODEL_BUILD)/hs_line_pipe_lostappend.m
	@grep -q "^  FREE_SEES_APPEND : 0;" $(MODEL_BUILD)/hs_line_pipe_lostappend.m
	rumur --threads 2 --output $(MODEL_BUILD)/hs_line_pipe_lostappend.c $(MODEL_BUILD)/hs_line_pipe_lostappend.m > /dev/null
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/hs_line_pipe_lostappend $(MODEL_BUILD)/hs_line_pipe_lostappend.c -lpthread
	@! $(MODEL_RUN) $(MODEL_BUILD)/hs_line_pipe_lostappend > $(MODEL_BUILD)/hs_line_pipe_lostappend.log 2>&1
	@grep -q "request appended to an MSHR that freed in the same cycle" $(MODEL_BUILD)/hs_line_pipe_lostappend.log
	@echo "model: hs_line_pipe with a free that misses the append finds the lost target"
	@sed -E 's/^(  SLOT_AHEAD +: )1;/\10;/' model/hs_line_pipe.m > $(MODEL_BUILD)/hs_line_pipe_headslot.m
	@grep -q -E "^  SLOT_AHEAD +: 0;" $(MODEL_BUILD)/hs_line_pipe_headslot.m
	rumur --threads 2 --output $(MODEL_BUILD)/hs_line_pipe_headslot.c $(MODEL_BUILD)/hs_line_pipe_headslot.m > /dev/null
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/hs_line_pipe_headslot $(MODEL_BUILD)/hs_line_pipe_headslot.c -lpthread
	@! $(MODEL_RUN) $(MODEL_BUILD)/hs_line_pipe_headslot > $(MODEL_BUILD)/hs_line_pipe_headslot.log 2>&1
	@grep -q "target read outside its list" $(MODEL_BUILD)/hs_line_pipe_headslot.log
	@echo "model: hs_line_pipe with a replay slot at the list head finds a read outside the list"
	@sed -E 's/^(  OFFER_REGISTERED +: )1;/\10;/' model/hs_line_pipe.m > $(MODEL_BUILD)/hs_line_pipe_offer.m
	@grep -q -E "^  OFFER_REGISTERED +: 0;" $(MODEL_BUILD)/hs_line_pipe_offer.m
	rumur --threads 2 --deadlock-detection stuttering --output $(MODEL_BUILD)/hs_line_pipe_offer.c $(MODEL_BUILD)/hs_line_pipe_offer.m > /dev/null
	gcc -O2 -mcx16 -o $(MODEL_BUILD)/hs_line_pipe_offer $(MODEL_BUILD)/hs_line_pipe_offer.c -lpthread
	@! $(MODEL_RUN) $(MODEL_BUILD)/hs_line_pipe_offer > $(MODEL_BUILD)/hs_line_pipe_offer.log 2>&1
	@grep -q "deadlock" $(MODEL_BUILD)/hs_line_pipe_offer.log
	@echo "model: hs_line_pipe with an OWT entry offered in the cycle of its B finds the waiting MSHR never released"

clean:
	rm -rf $(BUILD)
