# Layout of the cache's, the pooling engine's and the Adagrad engine's tops
# at the layout size, outside CI

PNR_VARIANTS ?= train infer pool_train pool_infer ada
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
	echo "pnr: every top routed, met timing at both corners, proved equal and passed its gate-level tests"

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
# The routed netlists took up to 6.2 GB (inference) and 7.5 GB (training).
PNR_EQUIV_WALL ?= 3600
PNR_EQUIV_RSS ?= 10

# Prove the netlist $(2) of bzt_$(1)_top equal to the RTL, with the synthesis
# stages $(3) as hints, in the folder $(4)
define pnr_equiv
dir=$(4); rm -rf $$dir; mkdir -p $$dir/in; \
$(call pnr_flow,$(1)) bzt-reference REFERENCE=$$dir/in/ref.v > /dev/null \
  || { echo "pnr: reference of bzt_$(1)_top failed"; exit 1; }; \
cp $(2) $$dir/in/net.v || exit 1; \
cp -r $(3) $$dir/in/stages || exit 1; \
libs="$$($(call pnr_flow,$(1)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"; \
for lib in $$libs; do \
  case $$lib in *.gz) zcat $$lib > $$dir/in/$$(basename $$lib .gz) ;; *) cp $$lib $$dir/in/ ;; esac; \
done; \
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: 'bzt_$(1)_top'"; \
  echo "verilog_design2_top: 'bzt_$(1)_top'"; \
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
echo "pnr: equivalence of bzt_$(1)_top took $$(( $$(date +%s) - start )) s, exit $$status"; \
if [ $$status -ne 0 ]; then echo "pnr: bzt_$(1)_top is not proved equal to its RTL (exit $$status)"; exit 1; fi
endef

pnr-equiv-%:
	@echo "pnr: equivalence of the routed bzt_$*_top to its RTL"
	@$(call pnr_equiv,$*,$(call pnr_results,$*)/6_final.v,$(PNR_ROOT)/$*/synth/stages,$(PNR_ROOT)/$*/equiv); \
	echo "pnr: bzt_$*_top equal to its RTL"

# Equivalence of the RTL to a netlist synthesized earlier, to show that a
# change of the RTL leaves a variant's logic as it was. PNR_BASE names a copy
# of that run's synthesis folder (bzt_<variant>_top.v and stages/), kept
# outside $(PNR_ROOT) because the next synthesis replaces it.
PNR_BASE ?=

pnr-equiv-base-%:
	@[ -n "$(PNR_BASE)" ] || { echo "pnr: set PNR_BASE to the folder of the earlier netlist"; exit 1; }
	@[ -f $(PNR_BASE)/bzt_$*_top.v ] && [ -d $(PNR_BASE)/stages ] \
	  || { echo "pnr: $(PNR_BASE) holds no bzt_$*_top.v and stages/"; exit 1; }
	@echo "pnr: equivalence of the earlier bzt_$*_top netlist in $(PNR_BASE) to the present RTL"
	@$(call pnr_equiv,$*,$(abspath $(PNR_BASE))/bzt_$*_top.v,$(abspath $(PNR_BASE))/stages,$(PNR_ROOT)/$*/equiv-base); \
	echo "pnr: the earlier bzt_$*_top netlist is equal to the present RTL"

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
PNR_GATE_TESTS_pool_train = tb_pool_gate_reset tb_pool_rows
PNR_GATE_TESTS_pool_infer = tb_pool_gate_reset tb_pool_rows
PNR_GATE_TESTS_ada = tb_ada_gate_reset tb_ada_reset tb_ada_rows
PNR_GATE_FILES_train ?= dv/tb/gate_train.f
PNR_GATE_FILES_infer ?= dv/tb/gate_infer.f
PNR_GATE_FILES_pool_train ?= dv/pool/tb/gate_train.f
PNR_GATE_FILES_pool_infer ?= dv/pool/tb/gate_infer.f
PNR_GATE_FILES_ada ?= dv/ada/tb/gate.f
# C models of each harness
PNR_GATE_MODELS_train = dv/model/bzt_ref_fp.c
PNR_GATE_MODELS_infer = dv/model/bzt_ref_fp.c
PNR_GATE_MODELS_pool_train = dv/model/bzt_ref_fp.c
PNR_GATE_MODELS_pool_infer = $(PNR_GATE_MODELS_pool_train)
PNR_GATE_MODELS_ada = dv/model/bzt_ref_fp.c
PNR_GATE_SEED ?= 1

# Port widths of the harness against the netlist. The simulator connects
# ports by name and pads or cuts a port of another width without a word, so
# its width lints are run first and a finding on a line that instantiates the
# netlist (u_dut) fails the test. The harness's own width findings are counted
# and left. Any other error, or a failed run without a finding, fails too.
PNR_GATE_DUT = u_dut
PNR_PORT_LINT_OPT = --lint-only --verilator-lints

define pnr_port_check
awk -v dut='$(PNR_GATE_DUT)' -v status=$$status ' \
  /^[^: ]+:[0-9]+: error: .*\[WIDTH(EXPAND|TRUNC)\]$$/ { \
    split($$0, place, ":"); line = ""; row = 0; \
    while (row < place[2] && (getline text < place[1]) > 0) { row++; line = text } \
    close(place[1]); \
    if (row != place[2]) { other++; print "pnr: cannot read " place[1] ":" place[2] } \
    else if (index(line, dut)) { ports++; print } else { own++ } \
    next } \
  /: error: / { other++; print } \
  END { \
    if (status != 0 && ports + own + other == 0) { print "pnr: the port check stopped without a finding (exit " status ")"; exit 1 } \
    if (ports + other > 0) exit 1; \
    print "pnr: ports of the netlist match the harness (" own + 0 " width findings inside the harness left)" }'
endef

pnr-gate-%:
	@dir=$(PNR_ROOT)/$*/gate; mkdir -p $$dir; \
	[ -n "$(PNR_GATE_TESTS_$*)" ] && [ -f "$(PNR_GATE_FILES_$*)" ] \
	  || { echo "pnr: no gate-level tests or file list for bzt_$*_top"; exit 1; }; \
	grep -q -w $(PNR_GATE_DUT) $$(sed -e '/^[-+]/d' $(PNR_GATE_FILES_$*)) \
	  || { echo "pnr: no file of $(PNR_GATE_FILES_$*) instantiates $(PNR_GATE_DUT)"; exit 1; }; \
	for test in $(PNR_GATE_TESTS_$*); do \
	  echo "pnr: port widths of $$test against the synthesized bzt_$*_top"; \
	  $(SIM_CMD) $(PNR_PORT_LINT_OPT) -f $(PNR_GATE_FILES_$*) $(PNR_CELL_MODELS) $(PNR_ROOT)/$*/synth/bzt_$*_top.v \
	    $(PNR_GATE_MODELS_$*) -nospecify $(SIM_TOP_OPT) $$test > $$dir/$$test.ports.log 2>&1; status=$$?; \
	  $(pnr_port_check) $$dir/$$test.ports.log || { echo "pnr: $$test does not fit the ports of bzt_$*_top"; exit 1; }; \
	  echo "pnr: gate-level $$test on the synthesized bzt_$*_top"; \
	  $(SIM_CMD) -f $(PNR_GATE_FILES_$*) $(PNR_CELL_MODELS) $(PNR_ROOT)/$*/synth/bzt_$*_top.v \
	    $(PNR_GATE_MODELS_$*) -nospecify --threads 2 $(SIM_TOP_OPT) $$test $(SIM_SEED_OPT) $(PNR_GATE_SEED) \
	    > $$dir/$$test.log 2>&1 || { grep -v warning $$dir/$$test.log | tail -n 20; echo "pnr: $$test failed"; exit 1; }; \
	  grep -E '^tb_[a-z_]+: PASS' $$dir/$$test.log || { echo "pnr: $$test did not report a pass"; exit 1; }; \
	done
