# Layout of the 256-set build: gatesyn, then laypnr under the stock
# OpenROAD-flow-scripts with syn/config.mk, the equivalence check of the routed
# netlist, and the gate-level runs in Poppy. The Makefile calls only these
# variables.

PNR_BUILD   := $(BUILD)/pnr
PNR_CORES   ?= $(shell nproc)
PNR_FLOW    := $(PNR_BUILD)/flow
PNR_NETLIST := $(PNR_BUILD)/synth/hs_llc.v
PNR_RESULTS := $(PNR_FLOW)/results/asap7/hs_llc/base
PNR_REPORTS := $(PNR_FLOW)/reports/asap7/hs_llc/base
PNR_LOGS    := $(PNR_FLOW)/logs/asap7/hs_llc/base

# Synthesis of rtl/hs_llc_pnr.f, keeping the stage files for eqcheck. The
# units stay modules of their own, and the two largest are kept a level
# further down, so that each can be proved equal to its RTL alone.
PNR_KEEP := hs_ingress hs_tag_pipe hs_tag_bank hs_mshr_file hs_data_array hs_data_bank hs_evict \
            hs_pred_engine hs_pred_policy hs_steal_ctrl hs_regs hs_maint
comma := ,
empty :=
space := $(empty) $(empty)

pnr_synth = mkdir -p $(PNR_BUILD)/synth && TMPDIR=/tmp $(GATESYN) tools/pnr_synth.tcl hs_llc \
  rtl/hs_llc_pnr.f $(PNR_BUILD)/synth -threads 2 -seed $(SYNTH_SEED) -keep $(subst $(space),$(comma),$(PNR_KEEP)) \
  > $(PNR_BUILD)/synth/synth.log 2>&1

# The stock flow up to its final GDS, merged by KLayout, from a clean folder.
# The first call copies the netlist in. Later calls name those copies as old
# (-o), since the flow would otherwise copy the netlist anew and redo every
# stage.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_FLOW) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) $(1)

pnr_layout = rm -rf $(PNR_FLOW) && mkdir -p $(PNR_FLOW) && cd $(PNR_FLOW) && \
  { $(call pnr_flow,synth) && \
    $(call pnr_flow,-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
      $(PNR_RESULTS)/6_final.gds); } > $(PNR_BUILD)/flow.log 2>&1

# Release check of the flow's reports and its GDS
pnr_check = python3 tools/check_pnr.py $(PNR_REPORTS) $(PNR_LOGS) $(PNR_RESULTS)

# Equivalence in two steps. Step one proves each module of the synthesized
# netlist equal to its RTL at the parameters of its place, one eqcheck job a
# module, with the kept modules below it and the macros compared at their
# pins; the job of hs_llc proves the wiring of the units. Step two proves the
# routed netlist equal to the synthesized netlist it was built from, register
# by register, without fill and tap cells. eqcheck takes no linked path and
# wants its inputs one folder below the one it runs in, which the scripts
# see to. Each job has its own wall budget in seconds.
EQ_DIR    := $(PNR_BUILD)/eqcheck
EQ_BUDGET ?= 1800
EQ_ROUTED ?= $(PNR_RESULTS)/6_final.v
EQ_GOLDEN ?= $(PNR_RESULTS)/1_2_yosys.v
EQ_ONLY   ?=

# The eviction unit's job names the reset, so its proof holds from reset
# only. Without it the job gave no answer in 469 s: synthesis merged
# registers that agree only after reset, such as the write pointers of the
# AW FIFO and the W queue.
EQ_FROM_RESET := hs_evict

# The ingress's job lets the netlist fill the RTL's unknown values freely.
# Its per-row arrays have NUM_RDB_ROWS (160) entries and are read by 8-bit
# row numbers, so a read past the end is unknown in the RTL, and synthesis
# gives it some value. The slice reads only rows that it has allocated.
# With unknowns taken as free inputs the job gave no answer in 250 s.
EQ_X_CHOICE := hs_ingress
EQ_CELLS  := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
               $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group))
EQ_LIBS    = $(EQ_CELLS) $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib))

eq_modules = python3 tools/eq_modules.py $(PNR_NETLIST) $(EQ_DIR)/modules --top hs_llc \
  --filelist rtl/hs_llc_pnr.f --keep $(subst $(space),$(comma),$(PNR_KEEP)) \
  $(addprefix --lib ,$(EQ_LIBS)) --define HS_MACROS --define HS_NO_ASSERT \
  --job tools/eqcheck.yml --budget $(EQ_BUDGET) --gatesyn $(GATESYN) --eqcheck $(EQCHECK) \
  --from-reset $(subst $(space),$(comma),$(EQ_FROM_RESET)) --x-choice $(subst $(space),$(comma),$(EQ_X_CHOICE)) \
  $(if $(EQ_ONLY),--only $(EQ_ONLY)) \
  > $(EQ_DIR)/modules.log 2>&1

eq_routed = python3 tools/eq_routed.py $(EQ_GOLDEN) $(EQ_ROUTED) $(EQ_DIR)/routed --top hs_llc \
  --registers $(EQ_REGISTERS) \
  $(addprefix --lib ,$(EQ_LIBS)) --job tools/eqcheck_routed.yml --budget $(EQ_BUDGET) \
  --eqcheck $(EQCHECK) > $(EQ_DIR)/routed.log 2>&1

# Step two counts toward the RTL only if the layout started from the netlist
# of step one
eq_same_netlist = cmp -s $(EQ_GOLDEN) $(PNR_NETLIST)

# Step two takes the layout's record of registers that it removed as unread,
# from the .odb of the same stage as the netlist. Any stage's netlist can be
# written too, so that step two can be tried before routing is done.
EQ_ROUTED_DB      ?= $(PNR_RESULTS)/6_final.odb
EQ_REGISTERS      := $(EQ_DIR)/register_changes.tsv
EQ_LAYOUT         ?= $(PNR_RESULTS)/3_place.odb
EQ_LAYOUT_NETLIST := $(EQ_DIR)/layout.v

eq_registers = mkdir -p $(EQ_DIR) && rm -f $(EQ_REGISTERS) && PNR_LIBS="$(EQ_LIBS)" PNR_LAYOUT=$(EQ_ROUTED_DB) \
  PNR_REGISTERS_OUT=$(EQ_REGISTERS) $(LAYPNR) -exit tools/pnr_netlist.tcl > $(EQ_DIR)/registers.log 2>&1
eq_netlist = mkdir -p $(EQ_DIR) && PNR_LIBS="$(EQ_LIBS)" PNR_LAYOUT=$(EQ_LAYOUT) \
  PNR_NETLIST_OUT=$(EQ_LAYOUT_NETLIST) $(LAYPNR) -exit tools/pnr_netlist.tcl > $(EQ_DIR)/layout.log 2>&1

# Gate-level runs of the synthesized netlist in Poppy with the kit's cell
# models (timing off) and the macros' models. Every module of the netlist
# (the top and the kept units) is renamed, so that it can run beside the RTL.
GATE_DIR    := $(PNR_BUILD)/gates
GATE_MODELS  = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate_netlist = mkdir -p $(GATE_DIR) && \
  perl -0777 -pe 'my %kept = map { $$_ => 1 } /^module (\S+?)\(/mg; \
    s/^(module |  )([^\s(]+)(?=[ (])/$$kept{$$2} ? "$$1$$2_gates" : "$$1$$2"/mge' \
    $(PNR_NETLIST) > $(GATE_DIR)/hs_llc_gates.v

# $(call gate_sim,TEST,SEED,LOG): the test on the RTL with the netlist beside it
gate_sim = $(POPPY) sim -f dv/gate/gatesim.f $(GATE_DIR)/hs_llc_gates.v $(GATE_MODELS) -nospecify \
  --top tb --seed $(2) --threads 2 --two-state=random:$(2) --two-state-module hs_llc \
  +define+HS_CFG_PNR +incdir+$(GEN) +TEST=$(1) > $(3) 2>&1

# $(call xstart_sim,LOG): the netlist alone from unknown registers
xstart_sim = $(POPPY) sim -f dv/gate/xstart.f +define+HS_CFG_PNR $(GATE_DIR)/hs_llc_gates.v \
  $(GATE_MODELS) -nospecify --top tb_xstart --threads 2 > $(1) 2>&1
