SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export DESIGN_NICKNAME = mth_top_s
# the S tables and A store take the 256x32 macro and the reflector store the
# 2048x39 one, so both stay listed while their units are not yet wired
MACROS = fakeram7_128x64 fakeram7_64x256 fakeram_256x64 fakeram7_256x32 fakeram7_2048x39
include $(SYN_DIR)/common.mk
