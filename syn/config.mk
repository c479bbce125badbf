TLS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = tls_switch
export DESIGN_NICKNAME = tls_switch

# Default build with the ASAP7 macros and clock gate behind the wrappers
export VERILOG_FILES = $(addprefix $(TLS_ROOT)/,$(shell cat $(TLS_ROOT)/rtl/tls.f))
export VERILOG_INCLUDE_DIRS = $(TLS_ROOT)/rtl $(TLS_ROOT)/rtl/lib
export VERILOG_DEFINES = -D TLS_ASAP7 -D TLS_NUM_DSP=4 -D TLS_MPS=256
export SDC_FILE = $(TLS_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The platform's adder map builds ripple chains of half-size cells that are on its
# don't-use list. Without it adders take the flow's Kogge-Stone carry mapping.
export ADDER_MAP_FILE =

# MACROS
TLS_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(TLS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TLS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The fake macros have one timing corner, which is used at both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
