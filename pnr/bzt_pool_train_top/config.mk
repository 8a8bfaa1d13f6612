# Pooling engine training top at the layout size

export DESIGN_NAME = bzt_pool_train_top
BZT_FILE_LIST = bzt_pool_train.f

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(BZT_ROOT)/pnr/bzt_pool_train_top/constraint.sdc
export VERILOG_TOP_PARAMS = NumSlots 32 NumTenants 4
