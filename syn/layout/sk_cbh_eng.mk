# CBC engine layout

SK_TOP = sk_cbh_eng
SK_FLIST = $(SK_RTL)/egress.f
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export SDC_FILE = $(SK_ROOT)/syn/layout/sk_cbh_eng.sdc

# Standard cells only, so the core can be filled further
export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
