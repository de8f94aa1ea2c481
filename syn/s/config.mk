SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export DESIGN_NICKNAME = mth_top_s
MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256
include $(SYN_DIR)/common.mk
