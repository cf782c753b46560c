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

# The stock flow up to its final report, from a clean folder. The first call
# copies the netlist in. Later calls name those copies as old (-o), since the
# flow would otherwise copy the netlist anew and redo every stage.
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_FLOW) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(PNR_NETLIST) $(1)

pnr_layout = rm -rf $(PNR_FLOW) && mkdir -p $(PNR_FLOW) && cd $(PNR_FLOW) && \
  { $(call pnr_flow,synth) && \
    $(call pnr_flow,-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
      $(PNR_LOGS)/6_report.log); } > $(PNR_BUILD)/flow.log 2>&1

# Release check of the flow's reports
pnr_check = python3 tools/check_pnr.py $(PNR_REPORTS) $(PNR_LOGS)

# Equivalence of a netlist to the RTL of the 256-set build, macros compared
# at their pins: $(call eq_run,NETLIST). eqcheck takes no linked path and
# wants its inputs one folder below the one it runs in.
EQ_DIR   := $(PNR_BUILD)/eqcheck
EQ_LOG   := $(EQ_DIR)/eqcheck.log
EQ_CELLS := $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
              OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
              $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(group))
EQ_LIBS   = $(EQ_CELLS) $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib))

eq_run = rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in && \
  $(GATESYN) ref --top hs_llc $(addprefix --lib ,$(EQ_LIBS)) --ignore-assertions \
    -D HS_MACROS -D HS_NO_ASSERT -f rtl/hs_llc_pnr.f -o $(EQ_DIR)/in/ref.v > $(EQ_DIR)/ref.log 2>&1 && \
  cp $(1) $(EQ_DIR)/in/hs_llc.v && cp -r $(PNR_BUILD)/synth/stages $(EQ_DIR)/in/stages && \
  libs=$$(for lib in $(EQ_LIBS); do printf "'%s', " $$lib; done) && \
  sed -e "s|@LIBS@|$${libs%, }|" tools/eqcheck.yml > $(EQ_DIR)/job.yml && \
  cd $(EQ_DIR) && $(EQCHECK) --config job.yml > $(EQ_LOG) 2>&1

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
