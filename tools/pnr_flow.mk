# Targets added to the layout flow's Makefile, which exports its variables
# to them. SYNTH_OUT is the folder of the netlist and its reports.

.PHONY: bzt-netlist bzt-reference

# Synthesize the layout netlist from the flow's variables
bzt-netlist:
	mkdir -p $(SYNTH_OUT)
	RESULTS_DIR=$(SYNTH_OUT) REPORTS_DIR=$(SYNTH_OUT) SYNTH_GATESYN_STAGES=$(SYNTH_OUT)/stages \
	  SYNTH_GATESYN_TCL=$(BZT_ROOT)/tools/pnr_synth.tcl PNR_TOOL=laypnr \
	  gatesyn --orfs -o $(SYNTH_OUT)/$(DESIGN_NAME).v > $(SYNTH_OUT)/synth.log 2>&1 \
	  || { tail -n 30 $(SYNTH_OUT)/synth.log; exit 1; }
	grep -E 'FLOW-04[0-2]|^ERROR' $(SYNTH_OUT)/synth.log || true

# Write the RTL reference of the equivalence check
bzt-reference:
	mkdir -p $(dir $(REFERENCE))
	RESULTS_DIR=$(SYNTH_OUT) REPORTS_DIR=$(SYNTH_OUT) \
	  gatesyn --orfs -ref $(REFERENCE) > $(REFERENCE).log 2>&1 \
	  || { tail -n 30 $(REFERENCE).log; exit 1; }
