# Layout of both variants at the layout size, outside CI

PNR_VARIANTS ?= train infer
PNR_THREADS ?= 4
PNR_ROOT = $(abspath $(or $(BUILD),build))/pnr
PNR_TOOL_EXE ?= /usr/local/bin/laypnr

# The layout flow's Makefile, with the synthesis targets of tools/pnr_flow.mk
# and the variables of one variant's config.mk
define pnr_flow
$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile -f $(CURDIR)/tools/pnr_flow.mk \
  DESIGN_CONFIG=$(CURDIR)/pnr/bzt_$(1)_top/config.mk WORK_HOME=$(PNR_ROOT)/$(1) \
  NUM_CORES=$(PNR_THREADS) OPENROAD_EXE=$(PNR_TOOL_EXE) SYNTH_OUT=$(PNR_ROOT)/$(1)/synth
endef

pnr_results = $(PNR_ROOT)/$(1)/results/asap7/bzt_$(1)_top/base

PNR_STEPS = layout check equiv gate

.PHONY: pnr

# Run every step of every variant, and fail at the end if any step failed
pnr:
	@mkdir -p $(PNR_ROOT); failed=""; \
	for variant in $(PNR_VARIANTS); do \
	  for step in $(PNR_STEPS); do \
	    $(MAKE) --no-print-directory pnr-$$step-$$variant || { failed="$$failed $$step-$$variant"; \
	      [ $$step = layout ] && break; }; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: every variant routed, met timing at both corners, proved equal and passed its gate-level tests"

pnr-netlist-%:
	@echo "pnr: synthesis of bzt_$*_top at the layout size"
	@$(call pnr_flow,$*) bzt-netlist

pnr-layout-%: pnr-netlist-%
	@echo "pnr: layout of bzt_$*_top"
	@rm -rf $(PNR_ROOT)/$*/results $(PNR_ROOT)/$*/logs $(PNR_ROOT)/$*/reports $(PNR_ROOT)/$*/objects
	@$(call pnr_flow,$*) SYNTH_NETLIST_FILES=$(PNR_ROOT)/$*/synth/bzt_$*_top.v finish \
	  > $(PNR_ROOT)/$*/flow.log 2>&1 || { tail -n 40 $(PNR_ROOT)/$*/flow.log; exit 1; }

# Equivalence of the routed netlist to the RTL, with the synthesis stages as
# hints. The checker refuses inputs in its working folder, so they lie in in/.
PNR_EQUIV_WALL ?= 3600
PNR_EQUIV_RSS ?= 6

pnr-equiv-%:
	@echo "pnr: equivalence of the routed bzt_$*_top to its RTL"
	@dir=$(PNR_ROOT)/$*/equiv; rm -rf $$dir; mkdir -p $$dir/in; \
	$(call pnr_flow,$*) bzt-reference REFERENCE=$$dir/in/ref.v > /dev/null \
	  || { echo "pnr: reference of bzt_$*_top failed"; exit 1; }; \
	cp $(call pnr_results,$*)/6_final.v $$dir/in/net.v; \
	cp -r $(PNR_ROOT)/$*/synth/stages $$dir/in/stages; \
	libs="$$($(call pnr_flow,$*) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
	for lib in $$libs; do \
	  case $$lib in *.gz) zcat $$lib > $$dir/in/$$(basename $$lib .gz) ;; *) cp $$lib $$dir/in/ ;; esac; \
	done; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: 'bzt_$*_top'"; \
	  echo "verilog_design2_top: 'bzt_$*_top'"; \
	  echo "liberty_files: [$$(cd $$dir && ls in/*.lib | sed "s/.*/'&'/" | paste -sd, -)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(PNR_THREADS)"; \
	  echo "budget_wall_s: $(PNR_EQUIV_WALL)"; \
	  echo "budget_rss_gb: $(PNR_EQUIV_RSS)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'equiv.log'"; } > $$dir/job.yaml; \
	start=$$(date +%s); \
	cd $$dir && nice $(EQUIV_CMD) --config job.yaml > equiv.out 2>&1; status=$$?; \
	tail -n 5 equiv.out; \
	echo "pnr: equivalence of bzt_$*_top took $$(( $$(date +%s) - start )) s, exit $$status"; \
	if [ $$status -ne 0 ]; then echo "pnr: bzt_$*_top is not proved equal to its RTL (exit $$status)"; exit 1; fi; \
	echo "pnr: bzt_$*_top equal to its RTL"

# Read the flow's reports
pnr-check-%:
	@python3 pnr/check_layout.py $(PNR_ROOT)/$* bzt_$*_top

# Gate-level tests of the synthesized netlist with the kit's cell models: a
# reset from an unknown state, and a top-level test of each top
PNR_CELL_MODELS = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/, \
  asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
PNR_GATE_TESTS_train = tb_gate_reset tb_rows
PNR_GATE_TESTS_infer = tb_gate_reset tb_infer_lookup
PNR_GATE_SEED ?= 1

pnr-gate-%:
	@dir=$(PNR_ROOT)/$*/gate; mkdir -p $$dir; \
	for test in $(PNR_GATE_TESTS_$*); do \
	  echo "pnr: gate-level $$test on the synthesized bzt_$*_top"; \
	  $(SIM_CMD) -f dv/tb/gate_$*.f $(PNR_CELL_MODELS) $(PNR_ROOT)/$*/synth/bzt_$*_top.v \
	    dv/model/bzt_ref_fp.c -nospecify --threads 2 $(SIM_TOP_OPT) $$test $(SIM_SEED_OPT) $(PNR_GATE_SEED) \
	    > $$dir/$$test.log 2>&1 || { grep -v warning $$dir/$$test.log | tail -n 20; echo "pnr: $$test failed"; exit 1; }; \
	  grep -E '^tb_[a-z_]+: PASS' $$dir/$$test.log || { echo "pnr: $$test did not report a pass"; exit 1; }; \
	done
