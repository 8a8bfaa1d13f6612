# Inference top at the layout size

export DESIGN_NAME = bzt_infer_top
BZT_FILE_LIST = bzt_infer.f

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(BZT_ROOT)/pnr/bzt_infer_top/constraint.sdc
export VERILOG_TOP_PARAMS = NumTenants 4 NumSets 32 NumMshrs 16 NumRespRows 16 NumTrackers 16
