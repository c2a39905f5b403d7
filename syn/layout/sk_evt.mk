# Event and register unit layout

SK_TOP = sk_evt
SK_FLIST = $(SK_RTL)/egress.f
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export SDC_FILE = $(SK_ROOT)/syn/layout/sk_evt.sdc

# Leave room around the 32 counter register files for the queues
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.60
