# Inference top at the layout size

export DESIGN_NAME = bzt_infer_top
BZT_FILE_LIST = bzt_infer.f

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(BZT_ROOT)/pnr/bzt_infer_top/constraint.sdc
export VERILOG_TOP_PARAMS = NumTenants 4 NumSets 32 NumMshrs 16 NumRespRows 16 NumTrackers 16

# Keep the registers that the read-only build leaves constant behind its
# tied-off write side and accumulator (some 3,000 bits), so that the
# equivalence check can pair every register with the RTL's
export BZT_KEEP_REGISTERS = 1
