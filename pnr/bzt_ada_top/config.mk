# Adagrad engine top at the layout size

export DESIGN_NAME = bzt_ada_top
BZT_FILE_LIST = bzt_ada.f

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export SDC_FILE = $(BZT_ROOT)/pnr/bzt_ada_top/constraint.sdc
export VERILOG_TOP_PARAMS = NumTenants 4 StateRows 1024
