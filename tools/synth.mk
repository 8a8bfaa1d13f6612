# Synthesis and timing of one module or of every finished unit, outside CI

SYNTH_CMD ?= gatesyn
PNR_EXE ?= /usr/local/bin/laypnr

SYNTH_TOP ?= bzt_train_top
SYNTH_PARAMS ?=
SYNTH_FILES ?= rtl/bzt_train.f
SYNTH_SDC ?= syn/bzt.sdc
SYNTH_VT ?= RVT
SYNTH_THREADS ?= 4
SYNTH_EFFORT ?= 2
SYNTH_ROOT = $(or $(BUILD),build)/syn

# Units timed by synth-units
SYNTH_UNITS ?= bzt_csr bzt_keyhash bzt_axim bzt_sketch bzt_ingress bzt_egress \
  bzt_gradacc bzt_dataarr bzt_tagpipe bzt_mshr bzt_wbuf bzt_maint bzt_quota bzt_ram_sp

# Registers whose worst paths in and out are reported on their own
SYNTH_PATHS_bzt_keyhash = desc_q key_info_q

# The RAM wrapper alone is timed as one data array bank at full size
SYNTH_PARAMS_bzt_ram_sp = Depth=4096 Width=576

export FLOW_HOME SYNTH_VT SYNTH_THREADS SYNTH_EFFORT

# Synthesize module $top with parameters $params and path reports $paths,
# time hold on its netlist, and fail on negative setup slack or a missing
# result. Hold before layout is reported, not judged, because the layout
# buffers the reset and repairs hold.
define synth_module
out=$(SYNTH_ROOT)/$$top; mkdir -p $$out; rm -f $$out/summary.txt; \
echo "synth: $$top into $$out"; \
SYNTH_PATHS="$$paths" $(SYNTH_CMD) tools/synth.tcl $$top $$out $(SYNTH_FILES) $(SYNTH_SDC) $$params \
  > $$out/synth.log 2>&1 \
  || { tail -n 40 $$out/synth.log; echo "synth: $$top failed"; exit 1; }; \
grep -E '^synth:|FLOW-04[0-2]|PROOF-001|^Warning|^ERROR' $$out/synth.log; \
headroom=$$(sed -n 's/.*FLOW-041.* some \([0-9]*\) ps to spare.*/\1/p' $$out/synth.log); \
printf '%-22s %s\n' speed_headroom_ps "$${headroom:-none}" >> $$out/summary.txt; \
SYNTH_TOP=$$top SYNTH_OUT=$$out SYNTH_SDC=$(SYNTH_SDC) $(PNR_EXE) -exit tools/synth_hold.tcl \
  > $$out/hold.log 2>&1 \
  || { tail -n 40 $$out/hold.log; echo "synth: hold timing of $$top failed"; exit 1; }; \
cat $$out/summary.txt; \
grep -q '^hold_slack_fast_ps' $$out/summary.txt \
  || { echo "synth: summary of $$top is incomplete"; exit 1; }; \
if grep -q 'FLOW-042' $$out/synth.log; then echo "synth: $$top misses the clock"; exit 1; fi; \
awk '$$1 == "setup_slack_ps" && $$2 < 0 { bad = 1; print "synth: negative setup slack" } \
  END { exit bad }' $$out/summary.txt
endef

# Print one line of the results table for module $top
define synth_row
awk -v unit=$$top '{ v[$$1] = $$2; if ($$1 == "setup_path") path = $$2 " -> " $$4 } \
  END { printf "%-12s %7s %8s %7s %7s %7s %9s %6s %9s  %s\n", unit, \
  v["setup_slack_ps"], v["speed_headroom_ps"], v["hold_slack_slow_ps"], v["hold_slack_fast_ps"], \
  v["cells"], v["registers"], v["macros"], v["area_um2"], path }' $(SYNTH_ROOT)/$$top/summary.txt
endef

.PHONY: synth-one synth-units

synth-one:
	@top=$(SYNTH_TOP); params="$(or $(SYNTH_PARAMS),$(SYNTH_PARAMS_$(SYNTH_TOP)))"; \
	paths="$(SYNTH_PATHS_$(SYNTH_TOP))"; \
	$(synth_module)

synth-units:
	@mkdir -p $(SYNTH_ROOT); failed=""; \
	$(foreach unit,$(SYNTH_UNITS),top=$(unit); params="$(SYNTH_PARAMS_$(unit))"; \
	  paths="$(SYNTH_PATHS_$(unit))"; ( $(synth_module) ) || failed="$$failed $$top";) \
	printf '%-12s %7s %8s %7s %7s %7s %9s %6s %9s  %s\n' module setup headroom hold_ss hold_ff cells registers macros area "critical path" \
	  > $(SYNTH_ROOT)/units.txt; \
	for top in $(SYNTH_UNITS); do \
	  if [ -f $(SYNTH_ROOT)/$$top/summary.txt ]; then $(synth_row) >> $(SYNTH_ROOT)/units.txt; \
	  else echo "$$top: no result" >> $(SYNTH_ROOT)/units.txt; fi; \
	done; \
	cat $(SYNTH_ROOT)/units.txt; \
	if [ -n "$$failed" ]; then echo "synth: failed or negative slack:$$failed"; exit 1; fi; \
	echo "synth: every unit met the clock"
