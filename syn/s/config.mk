SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export DESIGN_NICKNAME = mth_top_s
MACROS = fakeram7_256x32 fakeram_256x64 fakeregfile_128x64
include $(SYN_DIR)/common.mk

