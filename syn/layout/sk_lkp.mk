# SA table layout

SK_TOP = sk_lkp
SK_FLIST = $(SK_RTL)/ingress.f
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export SDC_FILE = $(SK_ROOT)/syn/layout/sk_lkp.sdc

# Leave room around the table macros for the hashed lookup logic
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60
