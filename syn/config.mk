BGL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
UNIT ?= bgl_acq_ctrl

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# SOURCES
# rtl/bdm.f with its nested -f lists expanded, paths relative to the repository
bgl_list = $(if $(1),$(shell sed -e 's://.*::' -e 's/^ *-f */-f:/' $(BGL_ROOT)/rtl/$(1)))
bgl_expand = $(foreach item,$(call bgl_list,$(1)),$(if $(filter -f:%,$(item)),$(call bgl_expand,$(patsubst -f:%,%,$(item))),$(BGL_ROOT)/$(item)))
unexport bgl_list bgl_expand
export VERILOG_FILES := $(call bgl_expand,bdm.f)
export VERILOG_DEFINES = -D BGL_ASAP7_MACROS
export SDC_FILE = $(BGL_ROOT)/syn/pnr.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ABC_CLOCK_PERIOD_IN_PS = 2500
# The Kogge-Stone map of the synthesis run is kept, not the platform full-adder cells.
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# per-corner slack and unrouted nets, written after the final report
export POST_FINAL_REPORT_TCL = $(BGL_ROOT)/syn/pnr_corners.tcl

# hold buffer limit of the timing repairs
export PRE_CTS_TCL = $(BGL_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BGL_ROOT)/syn/pnr_hold.tcl

# UNITS
# Units with macros get a lower utilization, so the rows beside a macro are
# either cut by the halo or wide enough to hold tap cells.
ifeq ($(UNIT),bgl_deinterleaver)
  export CORE_UTILIZATION = 30
endif
ifeq ($(UNIT),bgl_rs_decoder)
  export CORE_UTILIZATION = 35
  # Hold is repaired before detailed routing; a layout with no margin missed
  # fast-corner hold by 1.5 ps after it (syndrome buffer into a register-file
  # macro's write data), so the repairs aim 20 ps above zero.
  export HOLD_SLACK_MARGIN = 20
endif

# bgl_fir_rail is 69,600 cells at full width, so it is laid out with 10-bit
# samples and coefficients (34,109 cells from syn/synth.sh). The 65 taps, the
# pipeline and the 32-bit adder tree stay as at full width.
ifeq ($(UNIT),bgl_fir_rail)
  export VERILOG_TOP_PARAMS = SAMPLE_WIDTH 10 COEFF_WIDTH 10
endif

# The RS decoder is laid out for codes up to 14 parity bytes (33,718 cells from
# syn/synth.sh). Its stages, their pipelines, the rings and the control stay as
# at full size, with fewer GF(256) multipliers in every stage.
ifeq ($(UNIT),bgl_rs_decoder)
  export VERILOG_TOP_PARAMS = PARITY_CAPACITY 14
endif

# The FFT keeps its first stage and the delay-line macro at full width and
# narrows the rails after it to 11 bits (34,155 cells), so its twiddle
# multiplies are 11 by 16 bits instead of 16 by 16.
ifeq ($(UNIT),bgl_fft256)
  export VERILOG_TOP_PARAMS = DATA_WIDTH 11
endif

# The selector is laid out with skew FIFOs of 128 bytes instead of 192
# (32,082 cells). The control FIFOs and the selection stay as at full size.
ifeq ($(UNIT),bgl_div_select)
  export VERILOG_TOP_PARAMS = BYTE_DEPTH 128
endif
