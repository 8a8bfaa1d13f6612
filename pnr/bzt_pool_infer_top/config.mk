# Pooling engine inference top at the layout size

export DESIGN_NAME = bzt_pool_infer_top
BZT_FILE_LIST = bzt_pool_infer.f

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(BZT_ROOT)/pnr/bzt_pool_infer_top/constraint.sdc
export VERILOG_TOP_PARAMS = NumSlots 32 NumTenants 4
